module fme_job_context
  import fme_pkg::*;
  import fme_job_pkg::*;
#(
    parameter int CONTEXT_INDEX = 0,
    parameter int MAX_WIDTH = 3840,
    parameter int MAX_HEIGHT = 2160
) (
    input logic clk,
    input logic rst_n,

    // register access
    input  logic                    reg_ctx_req_valid_i,
    input  logic                    reg_ctx_req_write_i,
    input  logic [CTX_OFFSET_W-1:0] reg_ctx_req_offset_i,
    input  logic [  REG_DATA_W-1:0] reg_ctx_req_wdata_i,
    input  logic [  REG_STRB_W-1:0] reg_ctx_req_wstrb_i,
    output logic                    ctx_reg_rsp_valid_o,
    output logic [  REG_DATA_W-1:0] ctx_reg_rsp_rdata_o,

    // ring fetch
    output logic                       ctx_fetch_need_o,
    output axi_addr_t                  ctx_fetch_addr_o,
    input  logic                       fetch_ctx_grant_i,
    input  logic                       fetch_ctx_beat_valid_i,
    input  logic                       fetch_ctx_beat_second_i,
    input  logic      [AXI_DATA_W-1:0] fetch_ctx_beat_data_i,
    input  logic                       fetch_ctx_beat_err_i,

    // dispatch
    output logic          ctx_sched_ready_o,
    output logic          ctx_sched_epoch_ok_o,
    output desc_t         ctx_sched_desc_o,
    output cfg_t          ctx_sched_cfg_o,
    output logic          ctx_sched_new_geometry_o,
    input  logic          sched_ctx_check_i,
    input  logic          sched_ctx_fire_i,
    output qp_row_t       ctx_sched_qp_row_o,
    input  logic    [1:0] sched_ctx_inflight_i,
    input  logic          sched_ctx_colmv_usable_i,

    // retirement without a slot
    output logic                ctx_cpl_retire_valid_o,
    output status_e             ctx_cpl_retire_status_o,
    output logic    [POC_W-1:0] ctx_cpl_retire_poc_o,
    input  logic                cpl_ctx_retire_ready_i,

    // events and state
    output logic ctx_job_abort_pending_o,
    output logic ctx_job_abort_done_o,
    output logic ctx_job_commit_reject_o
);

  localparam logic [CTX_W-1:0] ContextField = CTX_W'(CONTEXT_INDEX);

  // ring
  logic [AXI_ADDR_W-1:6] ring_base_q;
  logic [RING_INDEX_W-1:0] ring_size_q;
  logic [RING_INDEX_W-1:0] ring_head_q;
  logic [RING_INDEX_W-1:0] ring_tail_q;
  logic [RING_INDEX_W-1:0] ring_head_next;
  logic [RING_INDEX_W-1:0] ring_fetch_limit;
  logic ring_wrap;
  axi_addr_t fetch_addr_q;
  logic fetch_reload_q;
  logic fetch_pending_q;

  // descriptor held ahead of dispatch
  desc_t desc_q;
  logic desc_valid_q;
  status_e desc_status_q;
  logic desc_head_bad_q;
  logic desc_read_bad_q;
  logic desc_epoch_error_q;
  logic [REF_COUNT-1:0] beat_ref_supplied;
  logic beat_colmv_supplied;
  logic [63:0] beat_word[4];
  logic beat_first_bad;
  logic beat_second_bad;

  // banks and epochs
  // The edit bank lives in flops and the staged and active banks in two RAM slots, whose
  // roles swap when the staged bank binds.
  cfg_t edit_cfg_q;
  cfg_t slot_cfg_q[TABLE_SLOTS];
  logic active_slot_q;
  logic staged_slot;
  logic sched_slot;
  logic commit_slot;
  logic staged_valid_q;
  logic active_valid_q;
  logic [EPOCH_W-1:0] staged_epoch_q;
  logic [EPOCH_W-1:0] active_epoch_q;
  logic [EPOCH_W-1:0] next_epoch_q;
  logic [EPOCH_W-1:0] commit_epoch;
  logic [EPOCH_W-1:0] submit_epoch;
  logic match_active;
  logic match_staged;
  logic bind_staged;
  logic commit_fire;
  logic commit_valid;

  // edit table
  logic [TABLE_LANES-1:0][7:0] edit_table_q[QP_COUNT];
  logic [TABLE_LANES-1:0][7:0] edit_table_view[1 << QP_W];
  qp_row_t req_row;
  logic [QP_W-1:0] copy_index;
  qp_row_t copy_row;
  logic [TABLE_LANES-1:0] edit_lane_write;

  // post-commit copy
  logic copy_busy_q;
  logic [QP_W-1:0] copy_row_q;
  logic copy_slot_q;
  logic [QP_COUNT-1:0] copied_q;
  logic [(1<<QP_W)-1:0] copied_wide;
  logic copy_port_free;
  logic copy_step;
  logic copy_write;
  logic copy_row_last;
  logic sched_fire_q;
  logic save_needed;
  logic save_fire;

  // table RAM and the dispatch row
  logic ram_en;
  logic ram_we;
  logic [TABLE_ADDR_W-1:0] ram_addr;
  qp_row_t ram_rdata;
  logic sched_from_edit;
  logic sched_from_edit_q;

  // register access
  logic req_fire;
  logic req_write;
  logic req_table;
  logic req_table_row_ok;
  logic [QP_W-1:0] req_qp;
  logic req_lambda;
  logic req_table_write;
  logic req_commit;
  logic [REG_DATA_W-1:0] req_old;
  logic [REG_DATA_W-1:0] req_merged;
  logic [REG_DATA_W-1:0] read_data;
  logic rsp_valid_q;
  logic [REG_DATA_W-1:0] rsp_rdata_q;

  // abort and status
  logic abort_pending_q;
  logic [RING_INDEX_W-1:0] abort_tail_q;
  logic abort_done_q;
  logic commit_reject_q;
  logic doorbell_reject_q;
  logic abort_fire;
  logic abort_finish;
  logic doorbell_fire;
  logic doorbell_reject;
  logic status_clear_fire;
  logic retire_fire;

  function automatic logic [REG_DATA_W-1:0] strobe_merge(input logic [REG_DATA_W-1:0] old_value,
                                                         input logic [REG_DATA_W-1:0] new_value,
                                                         input logic [REG_STRB_W-1:0] strobe);
    logic [REG_DATA_W-1:0] merged;
    for (int b = 0; b < REG_STRB_W; b++) begin
      merged[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return merged;
  endfunction

  localparam logic [63:0] AddressBadBits = 64'hFFFF_FF00_0000_01FF;

  function automatic logic address_bad(input logic [63:0] address);
    return |(address & AddressBadBits);
  endfunction

  // The temporal thresholds take any value, so the check leaves them unread.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic config_valid(input cfg_t cfg);
    logic size_ok;
    logic search_ok;
    size_ok = (cfg.width[2:0] == '0) && (cfg.width >= PIC_DIM_W'(CTU_SIZE)) &&
        (cfg.width <= PIC_DIM_W'(MAX_WIDTH)) && (cfg.height[2:0] == '0) &&
        (cfg.height >= PIC_DIM_W'(CTU_SIZE)) && (cfg.height <= PIC_DIM_W'(MAX_HEIGHT));
    search_ok = (cfg.range_x[1:0] == '0) && (cfg.range_x <= RANGE_X_W'(RANGE_X_MAX)) &&
        (cfg.range_y[1:0] == '0) && (cfg.range_y <= RANGE_Y_W'(RANGE_Y_MAX)) &&
        (cfg.refs <= REFS_W'(REF_COUNT));
    return size_ok && search_ok;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // request decode
  assign req_write = reg_ctx_req_write_i;
  assign req_table = reg_ctx_req_offset_i[9];
  assign req_qp = reg_ctx_req_offset_i[8:3];
  assign req_lambda = reg_ctx_req_offset_i[2];
  assign req_table_row_ok = req_table && (req_qp <= QP_W'(QP_MAX));
  assign req_table_write = req_write && req_table_row_ok;
  assign req_commit = req_write && (reg_ctx_req_offset_i == CTX_COMMIT);

  // A table write to a row the copy has not reached first saves that row's committed
  // value into the RAM. The context stays out of the dispatch check in that cycle, so the
  // save always has the RAM port and no request ever waits.
  assign copied_wide = (1 << QP_W)'(copied_q);
  assign save_needed = copy_busy_q && req_table_write && !copied_wide[req_qp];
  assign req_fire = reg_ctx_req_valid_i;
  assign save_fire = req_fire && save_needed;

  // register read values
  always_comb begin
    read_data = '0;
    if (req_table_row_ok) begin
      read_data = req_lambda ? REG_DATA_W'(req_row.lambda) :
          {req_row.thr_flat, req_row.thr_homogeneous};
    end else begin
      unique case (reg_ctx_req_offset_i)
        CTX_RING_BASE_LO: read_data = {ring_base_q[31:6], 6'b0};
        CTX_RING_BASE_HI: read_data = REG_DATA_W'(ring_base_q[AXI_ADDR_W-1:32]);
        CTX_RING_SIZE: read_data = REG_DATA_W'(ring_size_q);
        CTX_RING_HEAD: read_data = REG_DATA_W'(ring_head_q);
        CTX_RING_TAIL: read_data = REG_DATA_W'(ring_tail_q);
        CTX_CFG_SIZE: read_data = {4'b0, edit_cfg_q.height, 4'b0, edit_cfg_q.width};
        CTX_CFG_SEARCH: begin
          read_data = {6'b0, edit_cfg_q.refs, 1'b0, edit_cfg_q.range_y, 8'b0, edit_cfg_q.range_x};
        end
        CTX_CFG_TEMPORAL: read_data = {16'b0, edit_cfg_q.temporal_thr_v, edit_cfg_q.temporal_thr_h};
        CTX_EPOCH: read_data = {staged_valid_q ? staged_epoch_q : '0, active_epoch_q};
        CTX_SUBMIT_EPOCH: read_data = {15'b0, staged_valid_q || active_valid_q, submit_epoch};
        CTX_STATUS: begin
          read_data = {
            14'b0,
            active_valid_q,
            staged_valid_q,
            4'b0,
            copy_busy_q,
            sched_ctx_colmv_usable_i,
            sched_ctx_inflight_i,
            4'b0,
            doorbell_reject_q,
            commit_reject_q,
            abort_done_q,
            abort_pending_q
          };
        end
        default: read_data = '0;
      endcase
    end
  end

  assign req_old = read_data;
  assign req_merged = strobe_merge(req_old, reg_ctx_req_wdata_i, reg_ctx_req_wstrb_i);

  // command decode
  assign commit_fire = req_fire && req_commit;
  assign commit_valid = config_valid(edit_cfg_q) && !copy_busy_q;
  assign abort_fire = req_fire && req_write && (reg_ctx_req_offset_i == CTX_ABORT) &&
      !abort_pending_q;
  assign doorbell_fire = req_fire && req_write && (reg_ctx_req_offset_i == CTX_RING_TAIL);
  assign doorbell_reject = doorbell_fire && (req_merged[RING_INDEX_W-1:0] >= ring_size_q);
  assign status_clear_fire = req_fire && req_write && (reg_ctx_req_offset_i == CTX_STATUS) &&
      reg_ctx_req_wstrb_i[0];

  // epoch check against the state of this cycle
  assign match_active = active_valid_q && (desc_q.epoch == active_epoch_q);
  assign match_staged = staged_valid_q && (desc_q.epoch == staged_epoch_q);
  assign staged_slot = !active_slot_q;
  assign sched_slot = match_active ? active_slot_q : staged_slot;
  assign bind_staged = sched_ctx_fire_i && !match_active && match_staged;
  assign commit_slot = bind_staged ? active_slot_q : staged_slot;

  assign ctx_sched_ready_o = desc_valid_q && (desc_status_q == STATUS_OK) &&
      !desc_epoch_error_q && !abort_pending_q && !save_fire;
  assign ctx_sched_epoch_ok_o = match_active || match_staged;
  assign ctx_sched_desc_o = desc_q;
  assign ctx_sched_cfg_o = slot_cfg_q[sched_slot];
  assign ctx_sched_new_geometry_o = !match_active && (!active_valid_q ||
      (slot_cfg_q[staged_slot].width != slot_cfg_q[active_slot_q].width) ||
      (slot_cfg_q[staged_slot].height != slot_cfg_q[active_slot_q].height) ||
      (slot_cfg_q[staged_slot].refs != slot_cfg_q[active_slot_q].refs));

  // A commit skips the active epoch, so a descriptor written for the new staged bank can
  // never match the old active one after the 16-bit count wraps. A bind in the same cycle
  // needs no skip, because the next epoch always follows the staged one being bound.
  assign commit_epoch = (active_valid_q && !bind_staged && (next_epoch_q == active_epoch_q)) ?
      next_epoch_q + 1'b1 : next_epoch_q;

  // epoch a descriptor must carry, in one read
  assign submit_epoch = staged_valid_q ? staged_epoch_q : active_epoch_q;

  // bank roles and epochs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_slot_q  <= 1'b0;
      staged_valid_q <= 1'b0;
      active_valid_q <= 1'b0;
      staged_epoch_q <= '0;
      active_epoch_q <= '0;
      next_epoch_q   <= '0;
    end else begin
      if (bind_staged) begin
        active_slot_q  <= staged_slot;
        active_valid_q <= 1'b1;
        active_epoch_q <= staged_epoch_q;
      end
      if (commit_fire && commit_valid) begin
        staged_valid_q <= 1'b1;
        staged_epoch_q <= commit_epoch;
        next_epoch_q   <= commit_epoch + 1'b1;
      end else if (bind_staged) begin
        staged_valid_q <= 1'b0;
      end
    end
  end

  // configuration fields, edit bank and committed slots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edit_cfg_q <= '0;
      for (int slot = 0; slot < TABLE_SLOTS; slot++) begin
        slot_cfg_q[slot] <= '0;
      end
    end else begin
      if (commit_fire && commit_valid) begin
        slot_cfg_q[commit_slot] <= edit_cfg_q;
      end else if (req_fire && req_write) begin
        unique case (reg_ctx_req_offset_i)
          CTX_CFG_SIZE: begin
            edit_cfg_q.width  <= req_merged[PIC_DIM_W-1:0];
            edit_cfg_q.height <= req_merged[16+:PIC_DIM_W];
          end
          CTX_CFG_SEARCH: begin
            edit_cfg_q.range_x <= req_merged[RANGE_X_W-1:0];
            edit_cfg_q.range_y <= req_merged[16+:RANGE_Y_W];
            edit_cfg_q.refs    <= req_merged[24+:REFS_W];
          end
          CTX_CFG_TEMPORAL: begin
            edit_cfg_q.temporal_thr_h <= req_merged[TEMPORAL_THR_W-1:0];
            edit_cfg_q.temporal_thr_v <= req_merged[8+:TEMPORAL_THR_W];
          end
          default: ;
        endcase
      end
    end
  end

  // edit table, byte lanes written by registers
  // The register port has a row multiplexer of its own, which also gives the row a first
  // write saves. The other serves the copy and a dispatch read of a row not yet copied,
  // taken in the cycle after the pick while the copy is paused, which keeps the pick out
  // of its select.
  // Rows past QP_MAX read as zero, so an out-of-range index never carries an
  // unknown row onto the RAM's write data.
  for (genvar row = 0; row < (1 << QP_W); row++) begin : g_table_view
    if (row < QP_COUNT) begin : g_row
      assign edit_table_view[row] = edit_table_q[row];
    end else begin : g_pad
      assign edit_table_view[row] = '0;
    end
  end

  assign req_row    = edit_table_view[req_qp];
  assign copy_index = sched_from_edit_q ? desc_q.qp : copy_row_q;
  assign copy_row   = edit_table_view[copy_index];

  always_comb begin
    edit_lane_write = '0;
    if (req_fire && req_write && req_table_row_ok) begin
      edit_lane_write = req_lambda ? {reg_ctx_req_wstrb_i[1:0], 4'b0} : {2'b0, reg_ctx_req_wstrb_i};
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < TABLE_LANES; lane++) begin
      if (edit_lane_write[lane]) begin
        edit_table_q[req_qp][lane] <= reg_ctx_req_wdata_i[8*(lane%4)+:8];
      end
    end
  end

  // post-commit copy of the edit table into the new staged slot
  // The copy pauses while the context is checked for dispatch and in the cycle after a
  // pick, where its row multiplexer may serve the dispatch read. A check without a pick
  // lasts at most one round of the dispatch arbiter. A saving table write takes the port
  // from the copy for its cycle, and the copy then steps over the saved row without
  // writing it. A save in the cycle after a pick leaves the row being read intact,
  // because the macro changes its output only at the next clock edge.
  assign copy_port_free = !sched_ctx_check_i && !sched_fire_q;
  assign copy_row_last = (copy_row_q == QP_W'(QP_MAX));
  assign copy_step = copy_busy_q && copy_port_free && !save_fire;
  assign copy_write = copy_step && !copied_wide[copy_row_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_busy_q  <= 1'b0;
      copy_row_q   <= '0;
      copy_slot_q  <= 1'b0;
      copied_q     <= '0;
      sched_fire_q <= 1'b0;
    end else begin
      sched_fire_q <= sched_ctx_fire_i;
      if (commit_fire && commit_valid) begin
        copy_busy_q <= 1'b1;
        copy_row_q  <= '0;
        copy_slot_q <= commit_slot;
        copied_q    <= '0;
      end else begin
        if (copy_step) begin
          copy_row_q <= copy_row_q + 1'b1;
          copied_q[copy_row_q] <= 1'b1;
          if (copy_row_last) begin
            copy_busy_q <= 1'b0;
          end
        end
        if (save_fire) begin
          copied_q[req_qp] <= 1'b1;
        end
      end
    end
  end

  // table RAM port: dispatch reads, copy and save writes
  // The port is steered by the dispatch check rather than the pick, to keep the
  // arbiter off the macro's pins. A check that is not picked reads a row nobody takes,
  // and a save never meets a check.
  // A row of the slot under copy that is not yet copied is read from the edit table,
  // which still holds it, because a write to such a row saves it first.
  assign sched_from_edit = copy_busy_q && (sched_slot == copy_slot_q) && !copied_wide[desc_q.qp];
  assign ram_en = (sched_ctx_check_i && !sched_from_edit) || copy_write || save_fire;
  assign ram_we = !sched_ctx_check_i;
  assign ram_addr = sched_ctx_check_i ? {sched_slot, desc_q.qp} :
      save_fire ? {copy_slot_q, req_qp} : {copy_slot_q, copy_row_q};

  fme_ram_sp #(
      .DEPTH (TABLE_DEPTH),
      .WIDTH ($bits(qp_row_t)),
      .ADDR_W(TABLE_ADDR_W)
  ) u_table (
      .clk        (clk),
      .ram_en_i   (ram_en),
      .ram_we_i   (ram_we),
      .ram_addr_i (ram_addr),
      .ram_wdata_i(save_fire ? req_row : copy_row),
      .ram_rdata_o(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_from_edit_q <= 1'b0;
    end else begin
      sched_from_edit_q <= sched_ctx_fire_i && sched_from_edit;
    end
  end

  assign ctx_sched_qp_row_o = sched_from_edit_q ? copy_row : ram_rdata;

  // ring pointers, doorbell and fetch address
  assign ring_wrap = (ring_head_q + 1'b1) >= ring_size_q;
  assign ring_head_next = ring_wrap ? '0 : ring_head_q + 1'b1;
  assign ring_fetch_limit = abort_pending_q ? abort_tail_q : ring_tail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_base_q    <= '0;
      ring_size_q    <= '0;
      ring_head_q    <= '0;
      ring_tail_q    <= '0;
      fetch_addr_q   <= '0;
      fetch_reload_q <= 1'b0;
    end else begin
      fetch_reload_q <= 1'b0;
      if (req_fire && req_write && (reg_ctx_req_offset_i == CTX_RING_BASE_LO)) begin
        ring_base_q[31:6] <= req_merged[31:6];
        ring_head_q       <= '0;
        ring_tail_q       <= '0;
        fetch_reload_q    <= 1'b1;
      end else if (req_fire && req_write && (reg_ctx_req_offset_i == CTX_RING_BASE_HI)) begin
        ring_base_q[AXI_ADDR_W-1:32] <= req_merged[AXI_ADDR_W-33:0];
        fetch_reload_q               <= 1'b1;
      end else if (req_fire && req_write && (reg_ctx_req_offset_i == CTX_RING_SIZE)) begin
        ring_size_q <= req_merged[RING_INDEX_W-1:0];
      end else if (doorbell_fire && !doorbell_reject) begin
        ring_tail_q <= req_merged[RING_INDEX_W-1:0];
      end
      if (fetch_reload_q) begin
        fetch_addr_q <= {ring_base_q, 6'b0} + AXI_ADDR_W'({ring_head_q, 6'b0});
      end else if (fetch_ctx_grant_i) begin
        ring_head_q <= ring_head_next;
        fetch_addr_q <= ring_wrap ? {ring_base_q, 6'b0} : fetch_addr_q + AXI_ADDR_W'(DESCRIPTOR_BYTES);
      end
    end
  end

  assign ctx_fetch_need_o = !desc_valid_q && !fetch_pending_q && !fetch_reload_q &&
      (ring_head_q != ring_fetch_limit);
  assign ctx_fetch_addr_o = fetch_addr_q;

  // descriptor beats
  for (genvar w = 0; w < 4; w++) begin : g_beat_word
    assign beat_word[w] = fetch_ctx_beat_data_i[64*w+:64];
  end

  assign beat_ref_supplied = beat_word[0][DESC_REF_SUPPLIED_LSB+:REF_COUNT];
  assign beat_colmv_supplied = beat_word[0][DESC_COLMV_SUPPLIED_BIT];
  assign beat_first_bad = (beat_word[0][CTX_W-1:0] != ContextField) ||
      (beat_word[0][DESC_QP_LSB+:QP_W] > QP_W'(QP_MAX)) || address_bad(
      beat_word[1]
  ) || (beat_ref_supplied[0] && address_bad(
      beat_word[2]
  )) || (beat_ref_supplied[1] && address_bad(
      beat_word[3]
  ));
  assign beat_second_bad = (desc_q.ref_supplied[0] && address_bad(
      beat_word[0]
  )) || (desc_q.ref_supplied[1] && address_bad(
      beat_word[1]
  )) || (desc_q.colmv_supplied && address_bad(
      beat_word[2]
  )) || address_bad(
      beat_word[3]
  );

  assign retire_fire = ctx_cpl_retire_valid_o && cpl_ctx_retire_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_pending_q    <= 1'b0;
      desc_valid_q       <= 1'b0;
      desc_status_q      <= STATUS_OK;
      desc_head_bad_q    <= 1'b0;
      desc_read_bad_q    <= 1'b0;
      desc_epoch_error_q <= 1'b0;
    end else begin
      if (fetch_ctx_grant_i) begin
        fetch_pending_q <= 1'b1;
      end
      if (fetch_ctx_beat_valid_i && !fetch_ctx_beat_second_i) begin
        desc_head_bad_q <= beat_first_bad;
        desc_read_bad_q <= fetch_ctx_beat_err_i;
      end
      if (fetch_ctx_beat_valid_i && fetch_ctx_beat_second_i) begin
        fetch_pending_q    <= 1'b0;
        desc_valid_q       <= 1'b1;
        desc_epoch_error_q <= 1'b0;
        if (desc_read_bad_q || fetch_ctx_beat_err_i) begin
          desc_status_q <= STATUS_DESC_READ;
        end else if (desc_head_bad_q || beat_second_bad) begin
          desc_status_q <= STATUS_DESC_ERROR;
        end else begin
          desc_status_q <= STATUS_OK;
        end
      end
      if (sched_ctx_check_i && !ctx_sched_epoch_ok_o) begin
        desc_epoch_error_q <= 1'b1;
      end
      if (sched_ctx_fire_i || retire_fire) begin
        desc_valid_q       <= 1'b0;
        desc_epoch_error_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_ctx_beat_valid_i && !fetch_ctx_beat_second_i) begin
      desc_q.epoch          <= beat_word[0][DESC_EPOCH_LSB+:EPOCH_W];
      desc_q.qp             <= beat_word[0][DESC_QP_LSB+:QP_W];
      desc_q.ref_supplied   <= beat_ref_supplied;
      desc_q.colmv_supplied <= beat_colmv_supplied;
      desc_q.poc            <= beat_word[0][32+:POC_W];
      desc_q.src_addr       <= beat_word[1][AXI_ADDR_W-1:0];
      desc_q.ref_luma_addr  <= {beat_word[3][AXI_ADDR_W-1:0], beat_word[2][AXI_ADDR_W-1:0]};
    end
    if (fetch_ctx_beat_valid_i && fetch_ctx_beat_second_i) begin
      desc_q.ref_dec_addr <= {beat_word[1][AXI_ADDR_W-1:0], beat_word[0][AXI_ADDR_W-1:0]};
      desc_q.colmv_addr   <= beat_word[2][AXI_ADDR_W-1:0];
      desc_q.out_addr     <= beat_word[3][AXI_ADDR_W-1:0];
    end
  end

  // Descriptors that do not run post only when nothing of the context is in flight, so
  // entries keep the order in which the ring was read.
  assign ctx_cpl_retire_valid_o = desc_valid_q && (sched_ctx_inflight_i == '0) &&
      (abort_pending_q || desc_epoch_error_q || (desc_status_q != STATUS_OK));
  assign ctx_cpl_retire_status_o = abort_pending_q ? STATUS_ABORTED :
      desc_epoch_error_q ? STATUS_EPOCH_ERROR : desc_status_q;
  assign ctx_cpl_retire_poc_o = desc_q.poc;

  // abort
  assign abort_finish = abort_pending_q && (ring_head_q == abort_tail_q) && !fetch_pending_q &&
      !desc_valid_q && (sched_ctx_inflight_i == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_pending_q <= 1'b0;
      abort_tail_q    <= '0;
    end else begin
      if (abort_fire) begin
        abort_pending_q <= 1'b1;
        abort_tail_q    <= ring_tail_q;
      end else if (abort_finish) begin
        abort_pending_q <= 1'b0;
      end
    end
  end

  // context status, new events win over a clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_done_q      <= 1'b0;
      commit_reject_q   <= 1'b0;
      doorbell_reject_q <= 1'b0;
    end else begin
      if (abort_finish) begin
        abort_done_q <= 1'b1;
      end else if (status_clear_fire && reg_ctx_req_wdata_i[1]) begin
        abort_done_q <= 1'b0;
      end
      if (commit_fire && !commit_valid) begin
        commit_reject_q <= 1'b1;
      end else if (status_clear_fire && reg_ctx_req_wdata_i[2]) begin
        commit_reject_q <= 1'b0;
      end
      if (doorbell_reject) begin
        doorbell_reject_q <= 1'b1;
      end else if (status_clear_fire && reg_ctx_req_wdata_i[3]) begin
        doorbell_reject_q <= 1'b0;
      end
    end
  end

  assign ctx_job_abort_pending_o = abort_pending_q;
  assign ctx_job_abort_done_o = abort_finish;
  assign ctx_job_commit_reject_o = commit_fire && !commit_valid;

  // read response one cycle after the request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_rdata_q <= '0;
    end else begin
      rsp_valid_q <= req_fire;
      if (req_fire) begin
        rsp_rdata_q <= req_write ? '0 : read_data;
      end
    end
  end

  assign ctx_reg_rsp_rdata_o = rsp_rdata_q;

  assign ctx_reg_rsp_valid_o = rsp_valid_q;

endmodule
