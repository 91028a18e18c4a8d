module fme_job_fetch
  import fme_pkg::*;
  import fme_job_pkg::*;
#(
    parameter int CONTEXTS = 8
) (
    input logic clk,
    input logic rst_n,

    // contexts
    input  logic      [  CONTEXTS-1:0] ctx_fetch_need_i,
    input  axi_addr_t [  CONTEXTS-1:0] ctx_fetch_addr_i,
    output logic      [  CONTEXTS-1:0] fetch_ctx_grant_o,
    output logic      [  CONTEXTS-1:0] fetch_ctx_beat_valid_o,
    output logic                       fetch_ctx_beat_second_o,
    output logic      [AXI_DATA_W-1:0] fetch_ctx_beat_data_o,
    output logic                       fetch_ctx_beat_err_o,

    // completion entries, one reserved a descriptor
    input  logic fetch_cpl_credit_i,
    output logic fetch_cpl_reserve_o,

    // descriptor read client
    output logic     job_rd_req_valid,
    input  logic     job_rd_req_ready,
    output rd_req_t  job_rd_req,
    input  logic     job_rd_beat_valid,
    input  rd_beat_t job_rd_beat
);

  localparam int CtxIndexW = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam logic [BURST_LEN_W-1:0] DescriptorLen = BURST_LEN_W'(DESCRIPTOR_BYTES / AXI_STRB_W - 1);

  logic                    req_valid_q;
  rd_req_t                 req_q;
  logic    [CtxIndexW-1:0] req_ctx_q;
  logic    [CtxIndexW-1:0] rr_next_q;
  logic                    pick_valid;
  logic    [CtxIndexW-1:0] pick_ctx;
  logic                    issue;
  logic                    accepted;
  logic    [CtxIndexW-1:0] tag_ctx;
  logic                    beat_second_q;

  // Each context has one read in flight at most, so the tag FIFO never fills and its
  // status outputs are watched by the checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    tag_in_ready;
  logic                    tag_out_valid;
  logic    [  CtxIndexW:0] tag_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // round-robin pick among contexts that need a descriptor
  always_comb begin
    pick_valid = 1'b0;
    pick_ctx   = '0;
    for (int k = CONTEXTS - 1; k >= 0; k--) begin
      logic [CtxIndexW:0] candidate;
      candidate = {1'b0, rr_next_q} + (CtxIndexW + 1)'(k);
      if (candidate >= (CtxIndexW + 1)'(CONTEXTS)) begin
        candidate = candidate - (CtxIndexW + 1)'(CONTEXTS);
      end
      if (ctx_fetch_need_i[candidate[CtxIndexW-1:0]]) begin
        pick_valid = 1'b1;
        pick_ctx   = candidate[CtxIndexW-1:0];
      end
    end
  end

  // The tag FIFO has room for every context, so only the completion credit gates issue.
  assign issue = !req_valid_q && pick_valid && fetch_cpl_credit_i;
  assign accepted = req_valid_q && job_rd_req_ready;

  always_comb begin
    fetch_ctx_grant_o = '0;
    if (issue) begin
      fetch_ctx_grant_o[pick_ctx] = 1'b1;
    end
  end

  assign fetch_cpl_reserve_o = issue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_ctx_q   <= '0;
      rr_next_q   <= '0;
    end else begin
      if (issue) begin
        req_valid_q <= 1'b1;
        req_ctx_q   <= pick_ctx;
        rr_next_q   <= (32'(pick_ctx) == CONTEXTS - 1) ? '0 : pick_ctx + 1'b1;
      end else if (accepted) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      req_q.addr <= ctx_fetch_addr_i[pick_ctx];
      req_q.len  <= DescriptorLen;
    end
  end

  assign job_rd_req_valid = req_valid_q;
  assign job_rd_req = req_q;

  // contexts of requests in flight, in request order
  fme_fifo #(
      .WIDTH(CtxIndexW),
      .DEPTH(CONTEXTS)
  ) u_tag_fifo (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_in_valid_i (accepted),
      .fifo_in_ready_o (tag_in_ready),
      .fifo_in_data_i  (req_ctx_q),
      .fifo_out_valid_o(tag_out_valid),
      .fifo_out_ready_i(job_rd_beat_valid && job_rd_beat.last),
      .fifo_out_data_o (tag_ctx),
      .fifo_count_o    (tag_count)
  );

  // beat routing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_second_q <= 1'b0;
    end else if (job_rd_beat_valid) begin
      beat_second_q <= !beat_second_q;
    end
  end

  always_comb begin
    fetch_ctx_beat_valid_o = '0;
    if (job_rd_beat_valid) begin
      fetch_ctx_beat_valid_o[tag_ctx] = 1'b1;
    end
  end

  assign fetch_ctx_beat_second_o = beat_second_q;
  assign fetch_ctx_beat_data_o = job_rd_beat.data;
  assign fetch_ctx_beat_err_o = job_rd_beat.err;

endmodule
