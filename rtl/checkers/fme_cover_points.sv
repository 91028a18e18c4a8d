`ifndef SYNTHESIS
module fme_cover_points
  import fme_pkg::*;
  import fme_job_pkg::*;
#(
    parameter int CONTEXTS = 8
) (
    input logic clk,
    input logic rst_n,

    input logic irq,
    input logic notify_valid,
    input logic notify_ready,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [AXI_ID_W-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [AXI_ID_W-1:0] m_axi_arid,
    input logic [AXI_ADDR_W-1:0] m_axi_araddr,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic [AXI_ID_W-1:0] m_axi_rid,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [1:0] m_axi_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic m_axi_rlast,
    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic s_axil_wvalid,
    input logic s_axil_wready,

    input logic                                 job_reg_cpl_valid,
    input logic                                 reg_job_cpl_pop,
    input status_e                              job_reg_cpl_status,
    input logic        [COMPLETION_COUNT_W-1:0] job_reg_cpl_count,
    input logic                                 job_reg_cpl_error,
    input logic                                 job_reg_abort_done,
    input logic                                 job_reg_commit_reject,
    // Only context, reference use and field placement of a slot are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_t       [        SLOT_COUNT-1:0] job_slot_cfg,
    input slot_state_t [        SLOT_COUNT-1:0] job_slot_state,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                 job_sf_pic_valid,
    input logic                                 job_sf_pic_ready,
    input logic        [            SLOT_W-1:0] job_sf_pic_slot,

    input logic [RD_CLIENT_COUNT-1:0] rd_beat_valid,
    input logic [RD_CLIENT_COUNT-1:0] rd_beat_last,
    input logic [RD_CLIENT_COUNT-1:0] rd_beat_err,
    input logic                       wr_b_valid,
    input logic                       wr_b_err,

    input logic    win_rd_dec_req_valid,
    input logic    win_rd_dec_req_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input rd_req_t win_rd_dec_req,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                          full_req_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input win_full_req_t                 full_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [PIC_DIM_W-1:0] pic_width,
    input logic          [PIC_DIM_W-1:0] pic_height,

    input logic                sf_ana_row_valid,
    input logic                sf_ana_row_ready,
    input logic [IN_CTU_W-1:0] sf_ana_row_height
);

  localparam int FieldBytes = 512;
  localparam int SourceTileBytes = 8192;
  localparam logic [AXIL_ADDR_W-1:0] ContextBase = AXIL_ADDR_W'('h1000);
  localparam logic [9:0] AbortOffset = 10'h038;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // completion statuses, each seen as its entry is popped
  logic cpl_taken;
  assign cpl_taken = job_reg_cpl_valid && reg_job_cpl_pop;

  cov_status_ok :
  cover property (cpl_taken && job_reg_cpl_status == STATUS_OK);
  cov_status_aborted :
  cover property (cpl_taken && job_reg_cpl_status == STATUS_ABORTED);
  cov_status_epoch_error :
  cover property (cpl_taken && job_reg_cpl_status == STATUS_EPOCH_ERROR);
  cov_status_desc_error :
  cover property (cpl_taken && job_reg_cpl_status == STATUS_DESC_ERROR);
  cov_status_desc_read :
  cover property (cpl_taken && job_reg_cpl_status == STATUS_DESC_READ);
  cov_status_read_error :
  cover property (cpl_taken && job_reg_cpl_status == STATUS_READ_ERROR);
  cov_status_write_error :
  cover property (cpl_taken && job_reg_cpl_status == STATUS_WRITE_ERROR);
  cov_status_dependency :
  cover property (cpl_taken && job_reg_cpl_status == STATUS_DEPENDENCY);

  cov_abort_done :
  cover property (job_reg_abort_done);
  cov_cpl_error_posted :
  cover property (job_reg_cpl_error);
  cov_commit_rejected :
  cover property (job_reg_commit_reject);

  // completion queue
  cov_cpl_queue_full :
  cover property (job_reg_cpl_count == COMPLETION_COUNT_W'(COMPLETION_DEPTH));
  cov_cpl_pop_at_full :
  cover property (cpl_taken && job_reg_cpl_count == COMPLETION_COUNT_W'(COMPLETION_DEPTH));
  cov_cpl_pop_empty :
  cover property (reg_job_cpl_pop && !job_reg_cpl_valid);

  cov_irq_raised :
  cover property (!irq ##1 irq);

  // read and write errors by client
  // The decimated window and the co-located field share client 3, so a request
  // is taken for a field read when it lies in the field of a picture in flight.
  logic dec_client_colmv;
  logic dec_kind_queue[$];
  logic dec_beat_colmv;

  always_comb begin
    dec_client_colmv = 1'b0;
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      if (job_slot_state[slot].busy && job_slot_cfg[slot].colmv_use &&
          win_rd_dec_req.addr >= job_slot_cfg[slot].colmv_addr &&
          win_rd_dec_req.addr < job_slot_cfg[slot].colmv_addr +
              AXI_ADDR_W'(FieldBytes) * AXI_ADDR_W'(job_slot_cfg[slot].ctu_count)) begin
        dec_client_colmv = 1'b1;
      end
    end
  end

  always_comb begin
    dec_beat_colmv = 1'b0;
    if (dec_kind_queue.size() != 0) begin
      dec_beat_colmv = dec_kind_queue[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_kind_queue.delete();
    end else begin
      if (rd_beat_valid[RD_CLIENT_WINDOW_DEC] && rd_beat_last[RD_CLIENT_WINDOW_DEC] &&
          dec_kind_queue.size() != 0) begin
        void'(dec_kind_queue.pop_front());
      end
      if (win_rd_dec_req_valid && win_rd_dec_req_ready) begin
        dec_kind_queue.push_back(dec_client_colmv);
      end
    end
  end

  cov_read_error_descriptor :
  cover property (rd_beat_valid[RD_CLIENT_JOB] && rd_beat_err[RD_CLIENT_JOB]);
  cov_read_error_source :
  cover property (rd_beat_valid[RD_CLIENT_SOURCE] && rd_beat_err[RD_CLIENT_SOURCE]);
  cov_read_error_full_window :
  cover property (rd_beat_valid[RD_CLIENT_WINDOW_FULL] && rd_beat_err[RD_CLIENT_WINDOW_FULL]);
  cov_read_error_dec_window :
  cover property (rd_beat_valid[RD_CLIENT_WINDOW_DEC] && rd_beat_err[RD_CLIENT_WINDOW_DEC] &&
                  !dec_beat_colmv);
  cov_read_error_colmv :
  cover property (rd_beat_valid[RD_CLIENT_WINDOW_DEC] && rd_beat_err[RD_CLIENT_WINDOW_DEC] &&
                  dec_beat_colmv);
  cov_write_error :
  cover property (wr_b_valid && wr_b_err);

  // sixteen read bursts outstanding
  logic [5:0] reads_outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_outstanding <= '0;
    end else begin
      reads_outstanding <= reads_outstanding + 6'(m_axi_arvalid && m_axi_arready) -
          6'(m_axi_rvalid && m_axi_rlast);
    end
  end

  cov_reads_outstanding_max :
  cover property (reads_outstanding == 6'(READS_OUTSTANDING_MAX));

  // search windows clipped at each picture edge
  logic signed [PIC_DIM_W+1:0] full_left;
  logic signed [PIC_DIM_W+1:0] full_top;

  assign full_left = (PIC_DIM_W + 2)'(full_req.x);
  assign full_top  = (PIC_DIM_W + 2)'(full_req.y);

  cov_window_left_edge :
  cover property (full_req_valid && full_left < 0);
  cov_window_top_edge :
  cover property (full_req_valid && full_top < 0);
  cov_window_right_edge :
  cover property (full_req_valid && full_left + (PIC_DIM_W + 2)'(FULL_ROW_SAMPLES) > $signed(
      {2'b00, pic_width}
  ));
  cov_window_bottom_edge :
  cover property (full_req_valid && full_top >= $signed({2'b00, pic_height}));

  cov_last_row_56 :
  cover property (sf_ana_row_valid && sf_ana_row_ready && sf_ana_row_height == IN_CTU_W'(56));

  // references searched by each dispatched picture
  logic [1:0] dispatch_refs;
  assign dispatch_refs = 2'($countones(job_slot_cfg[job_sf_pic_slot].ref_use));

  cov_refs_zero :
  cover property (job_sf_pic_valid && job_sf_pic_ready && dispatch_refs == 2'd0);
  cov_refs_one :
  cover property (job_sf_pic_valid && job_sf_pic_ready && dispatch_refs == 2'd1);
  cov_refs_two :
  cover property (job_sf_pic_valid && job_sf_pic_ready && dispatch_refs == 2'd2);

  // slots and contexts in flight
  logic [SLOT_COUNT-1:0] slots_busy;
  logic [  CONTEXTS-1:0] contexts_busy;

  always_comb begin
    contexts_busy = '0;
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      slots_busy[slot] = job_slot_state[slot].busy;
      for (int context_index = 0; context_index < CONTEXTS; context_index++) begin
        if (job_slot_state[slot].busy && job_slot_cfg[slot].ctx == CTX_W'(context_index)) begin
          contexts_busy[context_index] = 1'b1;
        end
      end
    end
  end


  cov_all_slots_busy :
  cover property (&slots_busy);
  cov_all_contexts_busy :
  cover property (&contexts_busy);

  // a write error that reaches its picture ahead of a source read error or an abort
  // Write IDs name the picture slot. A source burst belongs to the slot whose source plane
  // holds its address, and its beats return in AR order.
  logic [SLOT_COUNT-1:0] slot_write_failed;
  logic                  source_request_found;
  logic [SLOT_W-1:0]     source_request_slot;
  logic [SLOT_W:0]       source_slot_queue[$];
  logic [SLOT_W:0]       source_beat_slot;
  logic                  source_error_after_write;

  always_comb begin
    source_request_found = 1'b0;
    source_request_slot  = '0;
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      if (job_slot_state[slot].busy && m_axi_araddr >= job_slot_cfg[slot].src_addr &&
          m_axi_araddr < job_slot_cfg[slot].src_addr +
              AXI_ADDR_W'(SourceTileBytes) * AXI_ADDR_W'(job_slot_cfg[slot].ctu_count)) begin
        source_request_found = 1'b1;
        source_request_slot  = SLOT_W'(slot);
      end
    end
  end

  always_comb begin
    source_beat_slot = '0;
    if (source_slot_queue.size() != 0) begin
      source_beat_slot = source_slot_queue[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_write_failed <= '0;
      source_slot_queue.delete();
    end else begin
      for (int slot = 0; slot < SLOT_COUNT; slot++) begin
        if (!job_slot_state[slot].busy) begin
          slot_write_failed[slot] <= 1'b0;
        end
      end
      if (m_axi_bvalid && m_axi_bready && m_axi_bresp != 2'b00) begin
        slot_write_failed[m_axi_bid[SLOT_W-1:0]] <= 1'b1;
      end
      if (m_axi_rvalid && m_axi_rready && m_axi_rid == AXI_ID_W'(RD_CLIENT_SOURCE) && m_axi_rlast &&
          source_slot_queue.size() != 0) begin
        void'(source_slot_queue.pop_front());
      end
      if (m_axi_arvalid && m_axi_arready && m_axi_arid == AXI_ID_W'(RD_CLIENT_SOURCE)) begin
        source_slot_queue.push_back({source_request_found, source_request_slot});
      end
    end
  end

  assign source_error_after_write = m_axi_rvalid && m_axi_rready &&
      m_axi_rid == AXI_ID_W'(RD_CLIENT_SOURCE) && m_axi_rresp[1] && source_beat_slot[SLOT_W] &&
      slot_write_failed[source_beat_slot[SLOT_W-1:0]] &&
      job_slot_state[source_beat_slot[SLOT_W-1:0]].failed;

  cov_write_error_before_source_error :
  cover property (source_error_after_write);

  // A register write is applied once both its address and its data have arrived.
  logic                   register_aw_held;
  logic                   register_w_held;
  logic [AXIL_ADDR_W-1:0] register_aw_addr;
  logic                   register_write;
  logic [AXIL_ADDR_W-1:0] register_write_addr;
  logic [AXIL_ADDR_W-1:0] context_offset;
  logic                   abort_write;
  logic                   abort_after_write_error;

  assign register_write = (register_aw_held || (s_axil_awvalid && s_axil_awready)) &&
      (register_w_held || (s_axil_wvalid && s_axil_wready));
  assign register_write_addr = s_axil_awvalid && s_axil_awready ? s_axil_awaddr : register_aw_addr;
  assign context_offset = register_write_addr - ContextBase;
  assign abort_write = register_write && register_write_addr >= ContextBase &&
      int'(context_offset[AXIL_ADDR_W-1:10]) < CONTEXTS && context_offset[9:0] == AbortOffset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      register_aw_held <= 1'b0;
      register_w_held  <= 1'b0;
      register_aw_addr <= '0;
    end else if (register_write) begin
      register_aw_held <= 1'b0;
      register_w_held  <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        register_aw_held <= 1'b1;
        register_aw_addr <= s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        register_w_held <= 1'b1;
      end
    end
  end

  always_comb begin
    abort_after_write_error = 1'b0;
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      if (abort_write && job_slot_state[slot].busy && !job_slot_state[slot].ended &&
          job_slot_state[slot].failed && slot_write_failed[slot] &&
          job_slot_cfg[slot].ctx == context_offset[10+:CTX_W]) begin
        abort_after_write_error = 1'b1;
      end
    end
  end

  cov_write_error_before_abort :
  cover property (abort_after_write_error);

  // requests that meet at the ports
  cov_notify_stall_with_response :
  cover property (notify_valid && !notify_ready && m_axi_bvalid);
  cov_register_read_and_write :
  cover property (s_axil_arvalid && s_axil_arready && s_axil_wvalid && s_axil_wready);

endmodule

bind fme_top fme_cover_points #(
    .CONTEXTS(CONTEXTS)
) u_fme_cover_points (
    .clk(clk),
    .rst_n(rst_n),
    .irq(irq),
    .notify_valid(notify_valid),
    .notify_ready(notify_ready),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_bid(m_axi_bid),
    .m_axi_bresp(m_axi_bresp),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .m_axi_rid(m_axi_rid),
    .m_axi_rresp(m_axi_rresp),
    .m_axi_rlast(m_axi_rlast),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr(s_axil_awaddr),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .job_reg_cpl_valid(u_job.job_reg_cpl_valid),
    .reg_job_cpl_pop(u_job.reg_job_cpl_pop),
    .job_reg_cpl_status(u_job.job_reg_cpl_entry.status),
    .job_reg_cpl_count(u_job.job_reg_cpl_count),
    .job_reg_cpl_error(u_job.job_reg_cpl_error),
    .job_reg_abort_done(u_job.job_reg_abort_done),
    .job_reg_commit_reject(u_job.job_reg_commit_reject),
    .job_slot_cfg(u_job.job_slot_cfg),
    .job_slot_state(u_job.job_slot_state),
    .job_sf_pic_valid(u_job.job_sf_pic_valid),
    .job_sf_pic_ready(u_job.job_sf_pic_ready),
    .job_sf_pic_slot(u_job.job_sf_pic_slot),
    .rd_beat_valid(u_axi_manager.rd_beat_valid),
    .rd_beat_last({
      u_axi_manager.rd_beat[3].last,
      u_axi_manager.rd_beat[2].last,
      u_axi_manager.rd_beat[1].last,
      u_axi_manager.rd_beat[0].last
    }),
    .rd_beat_err({
      u_axi_manager.rd_beat[3].err,
      u_axi_manager.rd_beat[2].err,
      u_axi_manager.rd_beat[1].err,
      u_axi_manager.rd_beat[0].err
    }),
    .wr_b_valid(u_axi_manager.wr_b_valid),
    .wr_b_err(u_axi_manager.wr_b_err),
    .win_rd_dec_req_valid(u_window.win_rd_dec_req_valid),
    .win_rd_dec_req_ready(u_window.win_rd_dec_req_ready),
    .win_rd_dec_req(u_window.win_rd_dec_req),
    .full_req_valid(u_window.u_control.u_full_read.me_win_full_req_valid),
    .full_req(u_window.u_control.u_full_read.me_win_full_req),
    .pic_width(u_window.u_control.u_full_read.pic_width),
    .pic_height(u_window.u_control.u_full_read.pic_height),
    .sf_ana_row_valid(u_source_fetch.sf_ana_row_valid),
    .sf_ana_row_ready(u_source_fetch.sf_ana_row_ready),
    .sf_ana_row_height(u_source_fetch.sf_ana_row.tag.height_in)
);
`endif
