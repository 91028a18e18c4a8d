module fme_job_props
  import fme_pkg::*;
  import fme_job_pkg::*;
#(
    parameter int CONTEXTS   = 1,
    parameter int MAX_WIDTH  = 128,
    parameter int MAX_HEIGHT = 128
) (
    input logic clk,

    // register bus and global controls
    input logic                  reg_job_req_valid,
    input logic                  reg_job_req_write,
    input logic [REG_ADDR_W-1:0] reg_job_req_addr,
    input logic [REG_DATA_W-1:0] reg_job_req_wdata,
    input logic [REG_STRB_W-1:0] reg_job_req_wstrb,
    input logic                  reg_job_enable,
    input logic                  reg_job_cpl_pop,

    // descriptor reads
    input logic        job_rd_req_ready,
    input logic        job_rd_beat_valid,
    input logic        job_rd_beat_err,
    input logic [63:0] job_rd_beat_header,

    // pipeline
    input logic                   job_sf_pic_ready,
    input logic                   job_win_pic_ready,
    input logic                   sf_job_ctu_start_valid,
    input logic [     SLOT_W-1:0] sf_job_ctu_start_slot,
    input logic [CTU_INDEX_W-1:0] sf_job_ctu_start_index,
    input logic                   sf_job_pic_started_valid,
    input logic [     SLOT_W-1:0] sf_job_pic_started_slot,
    input logic                   sf_job_err_valid,
    input logic [     SLOT_W-1:0] sf_job_err_slot,
    input logic                   win_job_err_valid,
    input logic [     SLOT_W-1:0] win_job_err_slot,
    input logic                   rw_job_ctu_done_valid,
    input logic [     SLOT_W-1:0] rw_job_ctu_done_slot,
    input logic                   rw_job_ctu_done_error,
    input logic [ SLOT_COUNT-1:0] unit_job_slot_reading
);

  localparam int CountW = COMPLETION_COUNT_W;
  localparam int OpenW = COMPLETION_COUNT_W + 1;

  logic                                      rst_n;
  logic                                      job_reg_req_ready;
  logic                                      job_reg_rsp_valid;
  logic        [REG_DATA_W-1:0]              job_reg_rsp_rdata;
  logic                                      job_reg_cpl_valid;
  completion_t                               job_reg_cpl_entry;
  logic        [    CountW-1:0]              job_reg_cpl_count;
  logic                                      job_reg_cpl_error;
  logic                                      job_reg_abort_done;
  logic                                      job_reg_commit_reject;
  logic                                      job_rd_req_valid;
  rd_req_t                                   job_rd_req;
  rd_beat_t                                  job_rd_beat;
  slot_t       [SLOT_COUNT-1:0]              job_slot_cfg;
  slot_state_t [SLOT_COUNT-1:0]              job_slot_state;
  logic                                      job_sf_pic_valid;
  logic        [    SLOT_W-1:0]              job_sf_pic_slot;
  logic                                      job_win_pic_valid;
  logic        [    SLOT_W-1:0]              job_win_pic_slot;
  logic                                      job_busy;
  logic                                      job_ctu_done;

  // read model
  logic                                      req_valid_q;
  logic                                      beat_second_q;
  logic        [     OpenW-1:0]              reads_open_q;
  logic                                      reserve;
  logic                                      pop;

  // completion accounting
  logic        [    CountW-1:0]              count_q;
  logic                                      pop_q;
  logic                                      push_seen;
  logic        [     OpenW-1:0]              reserved_q;

  // slot table
  logic        [SLOT_COUNT-1:0]              busy_q;
  logic        [SLOT_COUNT-1:0][EPOCH_W-1:0] epoch_q;
  cfg_t        [SLOT_COUNT-1:0]              slot_cfg_q;

  // reset in the first cycle only
  logic                                      reset_done_q = 1'b0;

  always @(posedge clk) begin
    reset_done_q <= 1'b1;
  end

  assign rst_n = reset_done_q;

  // the header word is free, and the rest of the descriptor is 0
  always_comb begin
    job_rd_beat            = '0;
    job_rd_beat.data[63:0] = job_rd_beat_header;
    job_rd_beat.last       = beat_second_q;
    job_rd_beat.err        = job_rd_beat_err;
  end

  fme_job #(
      .CONTEXTS  (CONTEXTS),
      .MAX_WIDTH (MAX_WIDTH),
      .MAX_HEIGHT(MAX_HEIGHT)
  ) u_job (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .reg_job_req_valid       (reg_job_req_valid),
      .reg_job_req_write       (reg_job_req_write),
      .reg_job_req_addr        (reg_job_req_addr),
      .reg_job_req_wdata       (reg_job_req_wdata),
      .reg_job_req_wstrb       (reg_job_req_wstrb),
      .job_reg_req_ready       (job_reg_req_ready),
      .job_reg_rsp_valid       (job_reg_rsp_valid),
      .job_reg_rsp_rdata       (job_reg_rsp_rdata),
      .reg_job_enable          (reg_job_enable),
      .reg_job_cpl_pop         (reg_job_cpl_pop),
      .job_reg_cpl_valid       (job_reg_cpl_valid),
      .job_reg_cpl_entry       (job_reg_cpl_entry),
      .job_reg_cpl_count       (job_reg_cpl_count),
      .job_reg_cpl_error       (job_reg_cpl_error),
      .job_reg_abort_done      (job_reg_abort_done),
      .job_reg_commit_reject   (job_reg_commit_reject),
      .job_rd_req_valid        (job_rd_req_valid),
      .job_rd_req_ready        (job_rd_req_ready),
      .job_rd_req              (job_rd_req),
      .job_rd_beat_valid       (job_rd_beat_valid),
      .job_rd_beat             (job_rd_beat),
      .job_slot_cfg            (job_slot_cfg),
      .job_slot_state          (job_slot_state),
      .job_sf_pic_valid        (job_sf_pic_valid),
      .job_sf_pic_ready        (job_sf_pic_ready),
      .job_sf_pic_slot         (job_sf_pic_slot),
      .job_win_pic_valid       (job_win_pic_valid),
      .job_win_pic_ready       (job_win_pic_ready),
      .job_win_pic_slot        (job_win_pic_slot),
      .sf_job_ctu_start_valid  (sf_job_ctu_start_valid),
      .sf_job_ctu_start_slot   (sf_job_ctu_start_slot),
      .sf_job_ctu_start_index  (sf_job_ctu_start_index),
      .sf_job_pic_started_valid(sf_job_pic_started_valid),
      .sf_job_pic_started_slot (sf_job_pic_started_slot),
      .sf_job_err_valid        (sf_job_err_valid),
      .sf_job_err_slot         (sf_job_err_slot),
      .win_job_err_valid       (win_job_err_valid),
      .win_job_err_slot        (win_job_err_slot),
      .rw_job_ctu_done_valid   (rw_job_ctu_done_valid),
      .rw_job_ctu_done_slot    (rw_job_ctu_done_slot),
      .rw_job_ctu_done_error   (rw_job_ctu_done_error),
      .unit_job_slot_reading   (unit_job_slot_reading),
      .job_busy                (job_busy),
      .job_ctu_done            (job_ctu_done)
  );

  // A request rises once for every descriptor, and the memory returns its two beats.
  assign reserve = job_rd_req_valid && !req_valid_q;
  assign pop = reg_job_cpl_pop && job_reg_cpl_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_q   <= 1'b0;
      beat_second_q <= 1'b0;
      reads_open_q  <= '0;
    end else begin
      req_valid_q <= job_rd_req_valid && !job_rd_req_ready;
      if (job_rd_beat_valid) begin
        beat_second_q <= !beat_second_q;
      end
      reads_open_q <= reads_open_q + OpenW'(job_rd_req_valid && job_rd_req_ready) -
          OpenW'(job_rd_beat_valid && beat_second_q);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      assume (!reg_job_req_valid && !job_rd_beat_valid);
    end else begin
      if (job_rd_beat_valid) begin
        assume (reads_open_q != '0);
      end
    end
  end

  // Entries pushed are seen one cycle later in the count.
  assign push_seen = (job_reg_cpl_count != count_q - CountW'(pop_q));

  always @(posedge clk) begin
    if (!rst_n) begin
      count_q    <= '0;
      pop_q      <= 1'b0;
      reserved_q <= '0;
    end else begin
      count_q    <= job_reg_cpl_count;
      pop_q      <= pop;
      reserved_q <= reserved_q + OpenW'(reserve) - OpenW'(push_seen);
    end
  end

  // slot table as last seen
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      for (int s = 0; s < SLOT_COUNT; s++) begin
        busy_q[s]     <= job_slot_state[s].busy;
        epoch_q[s]    <= job_slot_cfg[s].epoch;
        slot_cfg_q[s] <= job_slot_cfg[s].cfg;
      end
    end
  end

  // Descriptors reserved and not yet posted, as the unit holds them: a read in flight, a
  // descriptor waiting for dispatch, a picture between selection and its slot, or a
  // slot whose entry is not yet pushed. These lemmas name the unit's registers, so they
  // change with it.
  logic [CONTEXTS-1:0][1:0] held_by_context;
  logic [         4:0]      held_count;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_held
    assign held_by_context[c] = 2'(u_job.g_context[c].u_context.fetch_pending_q) +
        2'(u_job.g_context[c].u_context.desc_valid_q);
  end

  always_comb begin
    held_count = 5'(u_job.u_dispatch.s1_valid_q) + 5'(u_job.u_dispatch.s2_valid_q);
    for (int c = 0; c < CONTEXTS; c++) begin
      held_count = held_count + 5'(held_by_context[c]);
    end
    for (int s = 0; s < SLOT_COUNT; s++) begin
      held_count = held_count + 5'(job_slot_state[s].busy && !job_slot_state[s].ended);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // reservations and entries never exceed the queue, and no entry comes unreserved
      assert (32'(job_reg_cpl_count) + 32'(reserved_q) - 32'(push_seen) <= COMPLETION_DEPTH);
      if (push_seen) begin
        assert (reserved_q != '0);
      end

      // an abort ends only with every reserved entry posted
      if (job_reg_abort_done && CONTEXTS == 1) begin
        assert (reserved_q == OpenW'(push_seen));
      end

      // a running picture keeps its epoch and configuration
      for (int s = 0; s < SLOT_COUNT; s++) begin
        if (busy_q[s] && job_slot_state[s].busy) begin
          assert (job_slot_cfg[s].epoch == epoch_q[s]);
          assert (job_slot_cfg[s].cfg == slot_cfg_q[s]);
        end
      end

      // lemmas for the induction
      assert (32'(reserved_q) + 32'(reserve) - 32'(push_seen) == 32'(held_count));
      assert (32'(u_job.cpl_credit_q) + 32'(job_reg_cpl_count) + 32'(held_count) ==
              COMPLETION_DEPTH);
      if (req_valid_q) begin
        assert (u_job.u_fetch.req_valid_q);
      end
      assert (beat_second_q == u_job.u_fetch.beat_second_q);
      if (CONTEXTS == 1) begin
        assert (u_job.g_context[0].u_context.fetch_pending_q ==
                (u_job.u_fetch.req_valid_q || u_job.u_fetch.tag_count != '0));
        assert (!(u_job.g_context[0].u_context.fetch_pending_q &&
                  u_job.g_context[0].u_context.desc_valid_q));
        assert (!(u_job.u_dispatch.s1_valid_q && u_job.u_dispatch.s2_valid_q));
        assert (u_job.u_fetch.tag_count <= 1);
        assert (u_job.u_fetch.req_ctx_q == '0);
        if (u_job.u_fetch.tag_count != '0) begin
          assert (u_job.u_fetch.tag_ctx == '0);
        end
        assert (!(u_job.u_fetch.req_valid_q && u_job.u_fetch.tag_count != '0));
        if (u_job.u_fetch.tag_count == '0) begin
          assert (!beat_second_q);
        end
        assert (u_job.u_dispatch.inflight_q[0] <= 2'd2);
        assert (u_job.u_dispatch.s1_ctx_q == '0 && u_job.u_dispatch.s2_ctx_q == '0);
        if (u_job.u_dispatch.s2_valid_q) begin
          assert (u_job.u_dispatch.s2_slot_cfg_q.ctx == '0);
        end
        for (int s = 0; s < SLOT_COUNT; s++) begin
          assert (job_slot_cfg[s].ctx == '0);
          assert (!job_slot_state[s].ended || job_slot_state[s].busy);
        end
        assert (32'(u_job.u_dispatch.inflight_q[0]) == 32'(u_job.u_dispatch.s1_valid_q) +
                32'(u_job.u_dispatch.s2_valid_q) + 32'($countones(
            u_job.u_slots.slot_busy_o
        )));
      end
      assert (32'(reads_open_q) == 32'(u_job.u_fetch.tag_count));
      if (reads_open_q != '0) begin
        assert (u_job.u_fetch.tag_count <= CONTEXTS);
      end
    end
  end

endmodule
