`ifndef SYNTHESIS
module fme_cover_timing
  import fme_pkg::*;
  import fme_job_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   s_axil_awvalid,
    input logic                   s_axil_awready,
    input logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic                   s_axil_wvalid,
    input logic                   s_axil_wready,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [AXIL_DATA_W-1:0] s_axil_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [ REG_STRB_W-1:0] s_axil_wstrb,

    input logic                  reg_job_req_valid,
    input logic                  reg_job_req_write,
    input logic [REG_ADDR_W-1:0] reg_job_req_addr,
    input logic                  job_reg_req_ready,

    input logic                          reg_job_cpl_pop,
    input logic [COMPLETION_COUNT_W-1:0] job_reg_cpl_count,
    input logic                          job_reg_cpl_error,
    input logic                          job_reg_abort_done,
    input logic                          job_reg_commit_reject,

    input slot_t       [SLOT_COUNT-1:0] job_slot_cfg,
    input slot_state_t [SLOT_COUNT-1:0] job_slot_state,

    input logic              rw_job_ctu_done_valid,
    input logic [SLOT_W-1:0] rw_job_ctu_done_slot
);

  localparam logic [REG_ADDR_W-1:0] IRQ_STATUS_ADDR = 16'h018;
  localparam logic [9:0] RING_TAIL_OFFSET = 10'h010;
  localparam logic [9:0] COMMIT_OFFSET = 10'h030;
  localparam logic [9:0] ABORT_OFFSET = 10'h038;
  localparam logic [9:0] TABLE_OFFSET = 10'h200;

  // The dispatch select cycle is not visible at the unit ports. The slot written by a
  // dispatch first reads busy three cycles after its select (select, s1, s2, slot).
  localparam int SELECT_TO_BUSY = 3;

  logic [        REG_ADDR_W-1:0]            cover_aw_addr_q;
  logic [        REG_ADDR_W-1:0]            cover_w_addr;
  logic                                     cover_w_fire;
  logic                                     cover_w_apply_q;
  logic [        REG_ADDR_W-1:0]            cover_w_apply_addr_q;
  logic [                   3:1]            cover_w_apply_data_q;
  logic                                     cover_bus_fire;
  logic                                     cover_bus_context;
  logic [             CTX_W-1:0]            cover_bus_ctx;
  logic [                   9:0]            cover_bus_offset;
  logic                                     cover_commit_fire;
  logic                                     cover_abort_fire;
  logic                                     cover_tail_fire;
  logic                                     cover_table_wait;

  logic [        SLOT_COUNT-1:0]            cover_busy_q;
  logic                                     cover_alloc;
  logic [             CTX_W-1:0]            cover_alloc_ctx;
  logic                                     cover_last_retire;
  logic [             CTX_W-1:0]            cover_retire_ctx;

  logic [    SELECT_TO_BUSY-1:0]            cover_commit_pipe_q;
  logic [    SELECT_TO_BUSY-1:0]            cover_table_pipe_q;
  logic [    SELECT_TO_BUSY-1:0][CTX_W-1:0] cover_commit_ctx_pipe_q;
  logic [    SELECT_TO_BUSY-1:0][CTX_W-1:0] cover_table_ctx_pipe_q;
  logic [ CONTEXT_COUNT_MAX-1:0]            cover_abort_pending_q;
  logic                                     cover_pop_q;
  logic [COMPLETION_COUNT_W-1:0]            cover_count_q;

  logic                                     cover_commit_at_dispatch_check;
  logic                                     cover_commit_at_last_ctu_retire;
  logic                                     cover_doorbell_during_abort;
  logic                                     cover_w1c_with_event;
  logic                                     cover_table_write_at_dispatch_read;
  logic                                     cover_pop_at_post;
  logic                                     cover_partial_strobe;

  // hit counts, printed by the testbench
  int                                       hits_commit_at_dispatch_check;
  int                                       hits_commit_at_last_ctu_retire;
  int                                       hits_doorbell_during_abort;
  int                                       hits_w1c_with_event;
  int                                       hits_table_write_at_dispatch_read;
  int                                       hits_pop_at_post;
  int                                       hits_partial_strobe;

  // register port writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cover_aw_addr_q <= '0;
    else if (s_axil_awvalid && s_axil_awready) cover_aw_addr_q <= s_axil_awaddr;
  end

  assign cover_w_fire = s_axil_wvalid && s_axil_wready;
  assign cover_w_addr = s_axil_awvalid && s_axil_awready ? s_axil_awaddr : cover_aw_addr_q;

  // A global register write takes effect one cycle after its W handshake, because the
  // register file holds address and data first. The testbench never sends W ahead of AW.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cover_w_apply_q      <= 1'b0;
      cover_w_apply_addr_q <= '0;
      cover_w_apply_data_q <= '0;
    end else begin
      cover_w_apply_q      <= cover_w_fire && s_axil_wstrb[0];
      cover_w_apply_addr_q <= cover_w_addr;
      cover_w_apply_data_q <= s_axil_wdata[3:1];
    end
  end

  // register bus requests
  assign cover_bus_fire = reg_job_req_valid && reg_job_req_write && job_reg_req_ready;
  assign cover_bus_context = reg_job_req_addr >= CTX_REGION_BASE;
  assign cover_bus_ctx = CTX_W'((reg_job_req_addr - CTX_REGION_BASE) >> 10);
  assign cover_bus_offset = reg_job_req_addr[9:0];
  assign cover_commit_fire = cover_bus_fire && cover_bus_context && cover_bus_offset == COMMIT_OFFSET;
  assign cover_abort_fire = cover_bus_fire && cover_bus_context && cover_bus_offset == ABORT_OFFSET;
  assign cover_tail_fire = cover_bus_fire && cover_bus_context && cover_bus_offset == RING_TAIL_OFFSET;
  assign cover_table_wait = reg_job_req_valid && reg_job_req_write && cover_bus_context &&
      cover_bus_offset >= TABLE_OFFSET;

  // slot allocations and last CTU retirements
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cover_busy_q <= '0;
    else
      for (int slot = 0; slot < SLOT_COUNT; slot++) cover_busy_q[slot] <= job_slot_state[slot].busy;
  end

  always_comb begin
    cover_alloc = 1'b0;
    cover_alloc_ctx = '0;
    for (int slot = 0; slot < SLOT_COUNT; slot++)
    if (job_slot_state[slot].busy && !cover_busy_q[slot]) begin
      cover_alloc = 1'b1;
      cover_alloc_ctx = job_slot_cfg[slot].ctx;
    end
  end

  always_comb begin
    cover_retire_ctx = job_slot_cfg[rw_job_ctu_done_slot].ctx;
    cover_last_retire = rw_job_ctu_done_valid &&
        job_slot_state[rw_job_ctu_done_slot].ctus_acked + 1'b1 == job_slot_state[rw_job_ctu_done_slot].ctu_limit;
    for (int slot = 0; slot < SLOT_COUNT; slot++)
    if (slot != int'(rw_job_ctu_done_slot) && job_slot_state[slot].busy && job_slot_cfg[slot].ctx == cover_retire_ctx)
      cover_last_retire = 1'b0;
  end

  // requests held until their select cycle is known
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cover_commit_pipe_q     <= '0;
      cover_table_pipe_q      <= '0;
      cover_commit_ctx_pipe_q <= '0;
      cover_table_ctx_pipe_q  <= '0;
    end else begin
      cover_commit_pipe_q     <= {cover_commit_pipe_q[SELECT_TO_BUSY-2:0], cover_commit_fire};
      cover_table_pipe_q      <= {cover_table_pipe_q[SELECT_TO_BUSY-2:0], cover_table_wait};
      cover_commit_ctx_pipe_q <= {cover_commit_ctx_pipe_q[SELECT_TO_BUSY-2:0], cover_bus_ctx};
      cover_table_ctx_pipe_q  <= {cover_table_ctx_pipe_q[SELECT_TO_BUSY-2:0], cover_bus_ctx};
    end
  end

  // An abort done event clears every pending flag, because the event does not name its
  // context. The cover can only undercount when two contexts abort at once.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cover_abort_pending_q <= '0;
    else if (job_reg_abort_done) cover_abort_pending_q <= '0;
    else if (cover_abort_fire) cover_abort_pending_q[cover_bus_ctx] <= 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cover_pop_q   <= 1'b0;
      cover_count_q <= '0;
    end else begin
      cover_pop_q   <= reg_job_cpl_pop;
      cover_count_q <= job_reg_cpl_count;
    end
  end

  // meeting cycles
  assign cover_commit_at_dispatch_check = cover_alloc && cover_commit_pipe_q[SELECT_TO_BUSY-1] &&
      cover_commit_ctx_pipe_q[SELECT_TO_BUSY-1] == cover_alloc_ctx;
  assign cover_commit_at_last_ctu_retire = cover_commit_fire && cover_last_retire &&
      cover_bus_ctx == cover_retire_ctx;
  assign cover_doorbell_during_abort = cover_tail_fire && cover_abort_pending_q[cover_bus_ctx];
  assign cover_w1c_with_event = cover_w_apply_q && cover_w_apply_addr_q == IRQ_STATUS_ADDR &&
      |(cover_w_apply_data_q & {job_reg_commit_reject, job_reg_abort_done, job_reg_cpl_error});
  assign cover_table_write_at_dispatch_read = cover_alloc && cover_table_pipe_q[SELECT_TO_BUSY-1] &&
      cover_table_ctx_pipe_q[SELECT_TO_BUSY-1] == cover_alloc_ctx;
  // a post shows as a count that a pop did not lower, judged one cycle late
  assign cover_pop_at_post = cover_pop_q &&
      job_reg_cpl_count == cover_count_q + COMPLETION_COUNT_W'(cover_count_q == '0);
  assign cover_partial_strobe = cover_w_fire && s_axil_wstrb != '0 && s_axil_wstrb != '1;

  // verilator lint_off SYNCASYNCNET
  cov_commit_at_dispatch_check :
  cover property (@(posedge clk) disable iff (!rst_n) cover_commit_at_dispatch_check);
  cov_commit_at_last_ctu_retire :
  cover property (@(posedge clk) disable iff (!rst_n) cover_commit_at_last_ctu_retire);
  cov_doorbell_during_abort :
  cover property (@(posedge clk) disable iff (!rst_n) cover_doorbell_during_abort);
  cov_w1c_with_event :
  cover property (@(posedge clk) disable iff (!rst_n) cover_w1c_with_event);
  cov_table_write_at_dispatch_read :
  cover property (@(posedge clk) disable iff (!rst_n) cover_table_write_at_dispatch_read);
  cov_pop_at_post :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pop_at_post);
  cov_partial_strobe :
  cover property (@(posedge clk) disable iff (!rst_n) cover_partial_strobe);
  // verilator lint_on SYNCASYNCNET

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hits_commit_at_dispatch_check     <= 0;
      hits_commit_at_last_ctu_retire    <= 0;
      hits_doorbell_during_abort        <= 0;
      hits_w1c_with_event               <= 0;
      hits_table_write_at_dispatch_read <= 0;
      hits_pop_at_post                  <= 0;
      hits_partial_strobe               <= 0;
    end else begin
      hits_commit_at_dispatch_check     <= hits_commit_at_dispatch_check + int'(cover_commit_at_dispatch_check);
      hits_commit_at_last_ctu_retire    <= hits_commit_at_last_ctu_retire + int'(cover_commit_at_last_ctu_retire);
      hits_doorbell_during_abort <= hits_doorbell_during_abort + int'(cover_doorbell_during_abort);
      hits_w1c_with_event <= hits_w1c_with_event + int'(cover_w1c_with_event);
      hits_table_write_at_dispatch_read <= hits_table_write_at_dispatch_read +
          int'(cover_table_write_at_dispatch_read);
      hits_pop_at_post <= hits_pop_at_post + int'(cover_pop_at_post);
      hits_partial_strobe <= hits_partial_strobe + int'(cover_partial_strobe);
    end
  end

endmodule
`endif
