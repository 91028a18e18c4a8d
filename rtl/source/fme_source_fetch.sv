module fme_source_fetch
  import fme_pkg::*;
#(
    // Picture sizes are bounded by the job unit and checked in the bound checker.
    /* verilator lint_off UNUSEDPARAM */
    parameter int MAX_WIDTH  = 3840,
    parameter int MAX_HEIGHT = 2160
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst_n,

    // slot table
    // Only the geometry and source address of a slot are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_t       [SLOT_COUNT-1:0] job_slot_cfg,
    input slot_state_t [SLOT_COUNT-1:0] job_slot_state,
    /* verilator lint_on UNUSEDSIGNAL */

    // picture queue and progress
    input  logic                   job_sf_pic_valid,
    output logic                   job_sf_pic_ready,
    input  logic [     SLOT_W-1:0] job_sf_pic_slot,
    output logic                   sf_job_ctu_start_valid,
    output logic [     SLOT_W-1:0] sf_job_ctu_start_slot,
    output logic [CTU_INDEX_W-1:0] sf_job_ctu_start_index,
    output logic                   sf_job_pic_started_valid,
    output logic [     SLOT_W-1:0] sf_job_pic_started_slot,
    output logic                   sf_job_err_valid,
    output logic [     SLOT_W-1:0] sf_job_err_slot,
    output logic [ SLOT_COUNT-1:0] sf_job_slot_reading,

    // read client
    output logic     sf_rd_req_valid,
    input  logic     sf_rd_req_ready,
    output rd_req_t  sf_rd_req,
    input  logic     sf_rd_beat_valid,
    // Samples use the low 10 of their 16 bits.
    /* verilator lint_off UNUSEDSIGNAL */
    input  rd_beat_t sf_rd_beat,
    /* verilator lint_on UNUSEDSIGNAL */

    // analysis stream
    output logic     sf_ana_row_valid,
    input  logic     sf_ana_row_ready,
    output src_row_t sf_ana_row,

    // motion search
    output logic                                      sf_me_token_valid,
    input  logic                                      sf_me_token_ready,
    output me_token_t                                 sf_me_token,
    input  logic                                      me_sf_rd_en,
    input  logic      [SRC_ENTRY_W-1:0]               me_sf_rd_entry,
    input  logic      [            5:0]               me_sf_rd_row,
    output logic      [   CTU_SIZE-1:0][SAMPLE_W-1:0] sf_me_rd_samples,
    input  logic                                      me_sf_release
);

  localparam int QuarterCount = CTU_SIZE / BEAT_SAMPLES;
  localparam int QuarterWidth = BEAT_SAMPLES * SAMPLE_W;
  localparam int RowWidth = CTU_SIZE * SAMPLE_W;
  localparam int RowFifoDepth = 3;
  localparam int RowCountW = $clog2(RowFifoDepth + 1);
  localparam logic [SRC_ENTRY_W-1:0] LastEntry = SRC_ENTRY_W'(SRC_ENTRY_COUNT - 1);

  function automatic logic [SRC_ENTRY_W-1:0] next_entry(input logic [SRC_ENTRY_W-1:0] entry);
    return (entry == LastEntry) ? '0 : entry + 1'b1;
  endfunction

  // Reads by entry number pass the clamp, which gives the unused code a defined entry.
  // The pointers wrap at LastEntry, so the code never occurs.
  function automatic logic [SRC_ENTRY_W-1:0] clamp_entry(input logic [SRC_ENTRY_W-1:0] entry);
    return (entry > LastEntry) ? LastEntry : entry;
  endfunction

  logic                                           ready_enable_q;

  // picture walk
  logic                                           pic_active_q;
  logic      [         SLOT_W-1:0]                pic_slot_q;
  logic      [    CTU_INDEX_W-1:0]                pic_index_q;
  logic      [    CTU_COORD_W-1:0]                pic_cx_q;
  logic      [    CTU_COORD_W-1:0]                pic_cy_q;
  logic      [      PIC_DIM_W-1:0]                pic_width_left_q;
  logic      [      PIC_DIM_W-1:0]                pic_height_left_q;
  logic      [    CTU_COUNT_W-1:0]                pic_limit;
  logic                                           pic_below_limit;
  logic                                           pic_last_start;
  logic                                           pic_take;
  logic                                           pic_start;
  logic                                           pic_end;
  axi_addr_t                                      pic_src_addr;
  logic      [      PIC_DIM_W-1:0]                pic_width;
  logic      [    CTU_COORD_W-1:0]                pic_ctu_cols;
  ctu_tag_t                                       pic_tag;

  // entries
  logic      [    SRC_ENTRY_W-1:0]                alloc_ptr_q;
  logic      [SRC_ENTRY_COUNT-1:0]                entry_busy_q;
  logic      [SRC_ENTRY_COUNT-1:0]                entry_issuing_q;
  logic      [SRC_ENTRY_COUNT-1:0]                entry_received_q;
  logic      [SRC_ENTRY_COUNT-1:0]                entry_complete_q;
  logic      [SRC_ENTRY_COUNT-1:0]                entry_streamed_q;
  logic      [SRC_ENTRY_COUNT-1:0]                entry_token_sent_q;
  logic      [SRC_ENTRY_COUNT-1:0]                entry_released_q;
  logic      [SRC_ENTRY_COUNT-1:0]                entry_free;
  logic      [SRC_ENTRY_COUNT-1:0]                entry_stream_ready;
  logic      [SRC_ENTRY_COUNT-1:0]                entry_token_ready;
  ctu_tag_t                                       entry_tag_q        [SRC_ENTRY_COUNT];
  axi_addr_t                                      entry_addr_q       [SRC_ENTRY_COUNT];

  // reads
  logic      [    SRC_ENTRY_W-1:0]                issue_ptr_q;
  logic      [    BURST_LEN_W-1:0]                issue_burst_q;
  logic      [    BURST_LEN_W-1:0]                issue_last_burst;
  logic      [       IN_CTU_W-1:0]                issue_height;
  logic                                           issue_take;
  logic                                           issue_done;

  // returned beats
  logic      [    SRC_ENTRY_W-1:0]                recv_ptr_q;
  logic      [                7:0]                recv_beat_q;
  logic                                           recv_err_seen_q;
  logic      [         SLOT_W-1:0]                recv_slot;
  logic      [       IN_CTU_W-1:0]                recv_width;
  logic      [       IN_CTU_W-1:0]                recv_height;
  logic      [                5:0]                recv_row;
  logic      [                1:0]                recv_quarter;
  logic      [                5:0]                recv_last_column;
  logic                                           recv_last;
  logic      [   BEAT_SAMPLES-1:0][ SAMPLE_W-1:0] recv_samples;
  logic      [   BEAT_SAMPLES-1:0][ SAMPLE_W-1:0] recv_clamped;
  logic      [       SAMPLE_W-1:0]                recv_edge_q;
  logic      [       SAMPLE_W-1:0]                recv_edge;

  // clamped beat
  logic                                           wr_valid_q;
  logic      [    SRC_ENTRY_W-1:0]                wr_entry_q;
  logic      [                5:0]                wr_row_q;
  logic      [                1:0]                wr_quarter_q;
  logic      [   BEAT_SAMPLES-1:0][ SAMPLE_W-1:0] wr_samples_q;
  logic                                           wr_last_q;
  logic      [       IN_CTU_W-1:0]                wr_height_q;

  // whole rows
  logic      [ QuarterCount-2:0][QuarterWidth-1:0] row_stage_q;
  logic                                            row_write;
  logic      [     RowWidth-1:0]                   row_word;

  logic                                           dec_done_valid;
  logic      [    SRC_ENTRY_W-1:0]                dec_done_entry;
  dec_tile_t                                      dec_tile           [SRC_ENTRY_COUNT];

  // analysis stream
  logic      [    SRC_ENTRY_W-1:0]                ana_ptr_q;
  logic      [                5:0]                ana_row_q;
  ctu_tag_t                                       ana_tag;
  logic                                           ana_room;
  logic                                           ana_issue;
  logic                                           ana_inflight_q;
  ctu_tag_t                                       ana_tag_q;
  logic      [                5:0]                ana_out_row_q;
  logic      [                5:0]                ana_read_row;
  logic      [      RowCountW-1:0]                ana_fifo_count;
  logic      [    SRC_ENTRY_W-1:0]                ana_read_entry;
  logic      [    SRC_ENTRY_W-1:0]                ana_entry_q;
  logic      [SRC_ENTRY_COUNT-1:0][ RowWidth-1:0] ana_entry_data;
  logic      [       RowWidth-1:0]                ana_row_data;
  src_row_t                                       ana_push_row;
  // The read credit keeps the row FIFO from overflowing, and the FIFO checker flags a push when full.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                           ana_fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // motion search
  logic      [    SRC_ENTRY_W-1:0]                token_ptr_q;
  logic      [    SRC_ENTRY_W-1:0]                release_ptr_q;
  logic                                           token_take;
  logic      [       IN_CTU_W-1:0]                me_read_height;
  logic      [                5:0]                me_read_row;
  logic                                           me_read_valid_q;
  logic      [    SRC_ENTRY_W-1:0]                me_read_entry;
  logic      [    SRC_ENTRY_W-1:0]                me_entry_q;
  logic      [SRC_ENTRY_COUNT-1:0][ RowWidth-1:0] me_entry_data;
  logic      [       RowWidth-1:0]                me_row_data;
  logic      [       CTU_SIZE-1:0][ SAMPLE_W-1:0] me_samples_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_enable_q <= 1'b0;
    end else begin
      ready_enable_q <= 1'b1;
    end
  end

  // picture walk
  assign pic_src_addr = job_slot_cfg[pic_slot_q].src_addr;
  assign pic_width = job_slot_cfg[pic_slot_q].cfg.width;
  assign pic_ctu_cols = job_slot_cfg[pic_slot_q].ctu_cols;
  assign pic_limit = job_slot_state[pic_slot_q].ctu_limit;
  assign pic_below_limit = ({1'b0, pic_index_q} < pic_limit);
  assign pic_last_start = ({1'b0, pic_index_q} + 1'b1 >= pic_limit);
  assign job_sf_pic_ready = ready_enable_q && !pic_active_q;
  assign pic_take = job_sf_pic_valid && job_sf_pic_ready;
  assign pic_start = pic_active_q && pic_below_limit && !entry_busy_q[clamp_entry(alloc_ptr_q)];
  assign pic_end = pic_active_q && (!pic_below_limit || (pic_start && pic_last_start));

  assign pic_tag = '{
          slot: pic_slot_q,
          index: pic_index_q,
          cx: pic_cx_q,
          cy: pic_cy_q,
          width_in:
          (
          pic_width_left_q >= PIC_DIM_W'(CTU_SIZE)
          ) ?
          IN_CTU_W'(CTU_SIZE)
          :
          IN_CTU_W
          '(
          pic_width_left_q
          ),
          height_in:
          (
          pic_height_left_q >= PIC_DIM_W'(CTU_SIZE)
          ) ?
          IN_CTU_W'(CTU_SIZE)
          :
          IN_CTU_W
          '(
          pic_height_left_q
          )
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pic_active_q      <= 1'b0;
      pic_slot_q        <= '0;
      pic_index_q       <= '0;
      pic_cx_q          <= '0;
      pic_cy_q          <= '0;
      pic_width_left_q  <= '0;
      pic_height_left_q <= '0;
    end else begin
      if (pic_take) begin
        pic_active_q      <= 1'b1;
        pic_slot_q        <= job_sf_pic_slot;
        pic_index_q       <= '0;
        pic_cx_q          <= '0;
        pic_cy_q          <= '0;
        pic_width_left_q  <= job_slot_cfg[job_sf_pic_slot].cfg.width;
        pic_height_left_q <= job_slot_cfg[job_sf_pic_slot].cfg.height;
      end else begin
        if (pic_end) begin
          pic_active_q <= 1'b0;
        end
        if (pic_start) begin
          pic_index_q <= pic_index_q + 1'b1;
          if (pic_cx_q + 1'b1 == pic_ctu_cols) begin
            pic_cx_q          <= '0;
            pic_cy_q          <= pic_cy_q + 1'b1;
            pic_width_left_q  <= pic_width;
            pic_height_left_q <= pic_height_left_q - PIC_DIM_W'(CTU_SIZE);
          end else begin
            pic_cx_q         <= pic_cx_q + 1'b1;
            pic_width_left_q <= pic_width_left_q - PIC_DIM_W'(CTU_SIZE);
          end
        end
      end
    end
  end

  assign sf_job_ctu_start_valid = pic_start;
  assign sf_job_ctu_start_slot = pic_slot_q;
  assign sf_job_ctu_start_index = pic_index_q;
  assign sf_job_pic_started_valid = pic_end;
  assign sf_job_pic_started_slot = pic_slot_q;

  // entry state
  assign entry_free = entry_busy_q & entry_streamed_q & entry_released_q;
  assign entry_stream_ready = entry_complete_q & ~entry_streamed_q;
  assign entry_token_ready = entry_complete_q & ~entry_token_sent_q;
  assign issue_height = entry_tag_q[clamp_entry(issue_ptr_q)].height_in;
  assign issue_last_burst = BURST_LEN_W'((issue_height >> 2) - 1'b1);
  assign issue_take = sf_rd_req_valid && sf_rd_req_ready;
  assign issue_done = issue_take && (issue_burst_q == issue_last_burst);
  assign token_take = sf_me_token_valid && sf_me_token_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr_q        <= '0;
      entry_busy_q       <= '0;
      entry_issuing_q    <= '0;
      entry_received_q   <= '0;
      entry_complete_q   <= '0;
      entry_streamed_q   <= '0;
      entry_token_sent_q <= '0;
      entry_released_q   <= '0;
    end else begin
      if (pic_start) begin
        alloc_ptr_q <= next_entry(alloc_ptr_q);
      end
      for (int entry = 0; entry < SRC_ENTRY_COUNT; entry++) begin
        if (entry_free[entry]) begin
          entry_busy_q[entry]       <= 1'b0;
          entry_received_q[entry]   <= 1'b0;
          entry_complete_q[entry]   <= 1'b0;
          entry_streamed_q[entry]   <= 1'b0;
          entry_token_sent_q[entry] <= 1'b0;
          entry_released_q[entry]   <= 1'b0;
        end
        if (pic_start && alloc_ptr_q == SRC_ENTRY_W'(entry)) begin
          entry_busy_q[entry]    <= 1'b1;
          entry_issuing_q[entry] <= 1'b1;
        end
        if (issue_done && issue_ptr_q == SRC_ENTRY_W'(entry)) begin
          entry_issuing_q[entry] <= 1'b0;
        end
        if (sf_rd_beat_valid && recv_last && recv_ptr_q == SRC_ENTRY_W'(entry)) begin
          entry_received_q[entry] <= 1'b1;
        end
        if (dec_done_valid && dec_done_entry == SRC_ENTRY_W'(entry)) begin
          entry_complete_q[entry] <= 1'b1;
        end
        if (ana_issue && ana_row_q == 6'd63 && ana_ptr_q == SRC_ENTRY_W'(entry)) begin
          entry_streamed_q[entry] <= 1'b1;
        end
        if (token_take && token_ptr_q == SRC_ENTRY_W'(entry)) begin
          entry_token_sent_q[entry] <= 1'b1;
        end
        if (me_sf_release && release_ptr_q == SRC_ENTRY_W'(entry)) begin
          entry_released_q[entry] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pic_start) begin
      entry_tag_q[alloc_ptr_q]  <= pic_tag;
      entry_addr_q[alloc_ptr_q] <= pic_src_addr + AXI_ADDR_W'({pic_index_q, 13'd0});
    end
  end

  always_comb begin
    sf_job_slot_reading = '0;
    for (int entry = 0; entry < SRC_ENTRY_COUNT; entry++) begin
      if (entry_busy_q[entry] && !entry_received_q[entry]) begin
        sf_job_slot_reading[entry_tag_q[entry].slot] = 1'b1;
      end
    end
    if (pic_active_q && pic_below_limit) begin
      sf_job_slot_reading[pic_slot_q] = 1'b1;
    end
  end

  // read requests, four rows a burst
  assign sf_rd_req_valid = entry_issuing_q[clamp_entry(issue_ptr_q)];
  assign sf_rd_req = '{
          addr: entry_addr_q[clamp_entry(issue_ptr_q)] + AXI_ADDR_W'({issue_burst_q, 9'd0}),
          len: BURST_LEN_W'(BURST_BEATS_MAX - 1)
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_ptr_q   <= '0;
      issue_burst_q <= '0;
    end else if (issue_take) begin
      issue_burst_q <= issue_done ? '0 : issue_burst_q + 1'b1;
      if (issue_done) begin
        issue_ptr_q <= next_entry(issue_ptr_q);
      end
    end
  end

  // returned beats arrive in issue order because they share one ID
  assign recv_slot = entry_tag_q[clamp_entry(recv_ptr_q)].slot;
  assign recv_width = entry_tag_q[clamp_entry(recv_ptr_q)].width_in;
  assign recv_height = entry_tag_q[clamp_entry(recv_ptr_q)].height_in;
  assign recv_row = recv_beat_q[7:2];
  assign recv_quarter = recv_beat_q[1:0];
  assign recv_last_column = 6'(recv_width - 1'b1);
  assign recv_last = (recv_row == 6'(recv_height - 1'b1)) && (recv_quarter == 2'd3);

  // Columns past the edge take the sample at column W-1. Widths are multiples of 8, so the
  // edge sample is sample 7 or 15 of its beat and a later beat repeats the held value.
  always_comb begin
    for (int sample = 0; sample < BEAT_SAMPLES; sample ++) begin
      recv_samples[sample] = sf_rd_beat.data[16*sample+:SAMPLE_W];
    end
    recv_edge = recv_last_column[3] ? recv_samples[15] : recv_samples[7];
    for (int sample = 0; sample < BEAT_SAMPLES; sample ++) begin
      if (recv_quarter > recv_last_column[5:4]) begin
        recv_clamped[sample] = recv_edge_q;
      end else if (recv_quarter == recv_last_column[5:4] && 4'(sample) > recv_last_column[3:0]) begin
        recv_clamped[sample] = recv_edge;
      end else begin
        recv_clamped[sample] = recv_samples[sample];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recv_ptr_q       <= '0;
      recv_beat_q      <= '0;
      recv_err_seen_q  <= 1'b0;
      sf_job_err_valid <= 1'b0;
      sf_job_err_slot  <= '0;
      wr_valid_q       <= 1'b0;
    end else begin
      wr_valid_q       <= sf_rd_beat_valid;
      sf_job_err_valid <= sf_rd_beat_valid && sf_rd_beat.err && !recv_err_seen_q;
      if (sf_rd_beat_valid) begin
        sf_job_err_slot <= recv_slot;
        recv_beat_q <= recv_last ? '0 : recv_beat_q + 1'b1;
        recv_err_seen_q <= recv_last ? 1'b0 : (recv_err_seen_q || sf_rd_beat.err);
        if (recv_last) begin
          recv_ptr_q <= next_entry(recv_ptr_q);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sf_rd_beat_valid) begin
      if (recv_quarter == recv_last_column[5:4]) begin
        recv_edge_q <= recv_edge;
      end
      wr_entry_q   <= recv_ptr_q;
      wr_row_q     <= recv_row;
      wr_quarter_q <= recv_quarter;
      wr_samples_q <= recv_clamped;
      wr_last_q    <= recv_last;
      wr_height_q  <= recv_height;
    end
  end

  // whole rows
  // Quarters 0 to 2 of a row wait here and the row is written with quarter 3. The
  // readers see only complete entries, so the late write changes no read.
  always_ff @(posedge clk) begin
    for (int quarter = 0; quarter < QuarterCount - 1; quarter++) begin
      if (wr_valid_q && wr_quarter_q == 2'(quarter)) begin
        row_stage_q[quarter] <= wr_samples_q;
      end
    end
  end

  assign row_write = wr_valid_q && wr_quarter_q == 2'(QuarterCount - 1);
  assign row_word  = {wr_samples_q, row_stage_q};

  // buffer reads
  assign ana_tag = entry_tag_q[clamp_entry(ana_ptr_q)];
  assign ana_read_entry = clamp_entry(ana_ptr_q);
  assign me_read_entry = clamp_entry(me_sf_rd_entry);
  assign me_read_height = entry_tag_q[clamp_entry(me_sf_rd_entry)].height_in;
  assign ana_read_row = ({1'b0, ana_row_q} >= ana_tag.height_in) ? 6'(ana_tag.height_in - 1'b1) : ana_row_q;
  assign me_read_row = ({1'b0, me_sf_rd_row} >= me_read_height) ? 6'(me_read_height - 1'b1) : me_sf_rd_row;

  // source buffer, one copy a reader so the motion port never waits
  // Each entry has RAMs of its own, 64 rows deep, which map onto fakeregfile_64x64.
  // The 128-word cell that a RAM of all three entries takes has its power rails
  // 24 nm from its pins, and the router could not reach those pins cleanly.
  for (genvar entry = 0; entry < SRC_ENTRY_COUNT; entry++) begin : g_entry
    fme_ram_1r1w #(
        .DEPTH(CTU_SIZE),
        .WIDTH(RowWidth)
    ) u_motion_rows (
        .clk(clk),
        .ram_rd_en_i(me_sf_rd_en && me_read_entry == SRC_ENTRY_W'(entry)),
        .ram_rd_addr_i(me_read_row),
        .ram_rd_data_o(me_entry_data[entry]),
        .ram_wr_en_i(row_write && wr_entry_q == SRC_ENTRY_W'(entry)),
        .ram_wr_addr_i(wr_row_q),
        .ram_wr_data_i(row_word)
    );

    fme_ram_1r1w #(
        .DEPTH(CTU_SIZE),
        .WIDTH(RowWidth)
    ) u_analysis_rows (
        .clk(clk),
        .ram_rd_en_i(ana_issue && ana_read_entry == SRC_ENTRY_W'(entry)),
        .ram_rd_addr_i(ana_read_row),
        .ram_rd_data_o(ana_entry_data[entry]),
        .ram_wr_en_i(row_write && wr_entry_q == SRC_ENTRY_W'(entry)),
        .ram_wr_addr_i(wr_row_q),
        .ram_wr_data_i(row_word)
    );
  end

  assign me_row_data  = me_entry_data[clamp_entry(me_entry_q)];
  assign ana_row_data = ana_entry_data[clamp_entry(ana_entry_q)];

  // decimated tiles
  fme_decimator u_decimator (
      .clk(clk),
      .rst_n(rst_n),
      .dec_in_valid(wr_valid_q),
      .dec_in_entry(wr_entry_q),
      .dec_in_row(wr_row_q),
      .dec_in_quarter(wr_quarter_q),
      .dec_in_samples(wr_samples_q),
      .dec_in_last(wr_last_q),
      .dec_in_height(wr_height_q),
      .dec_done_valid(dec_done_valid),
      .dec_done_entry(dec_done_entry),
      .dec_tile(dec_tile)
  );

  // analysis rows, issued only with room for the read in flight
  assign ana_room  = (32'(ana_fifo_count) + 32'(ana_inflight_q) < RowFifoDepth);
  assign ana_issue = entry_stream_ready[clamp_entry(ana_ptr_q)] && ana_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ana_ptr_q      <= '0;
      ana_row_q      <= '0;
      ana_inflight_q <= 1'b0;
    end else begin
      ana_inflight_q <= ana_issue;
      if (ana_issue) begin
        ana_row_q <= ana_row_q + 1'b1;
        if (ana_row_q == 6'd63) begin
          ana_ptr_q <= next_entry(ana_ptr_q);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ana_issue) begin
      ana_tag_q     <= ana_tag;
      ana_out_row_q <= ana_row_q;
      ana_entry_q   <= ana_read_entry;
    end
  end

  assign ana_push_row = '{tag: ana_tag_q, row: ana_out_row_q, samples: ana_row_data};

  fme_fifo #(
      .WIDTH($bits(src_row_t)),
      .DEPTH(RowFifoDepth)
  ) u_row_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid_i(ana_inflight_q),
      .fifo_in_ready_o(ana_fifo_in_ready),
      .fifo_in_data_i(ana_push_row),
      .fifo_out_valid_o(sf_ana_row_valid),
      .fifo_out_ready_i(sf_ana_row_ready),
      .fifo_out_data_o(sf_ana_row),
      .fifo_count_o(ana_fifo_count)
  );

  // motion token and release, both in entry order
  assign sf_me_token_valid = entry_token_ready[clamp_entry(token_ptr_q)];
  assign sf_me_token = '{
          tag: entry_tag_q[clamp_entry(token_ptr_q)],
          entry: token_ptr_q,
          dec_tile: dec_tile[clamp_entry(token_ptr_q)]
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_ptr_q   <= '0;
      release_ptr_q <= '0;
    end else begin
      if (token_take) begin
        token_ptr_q <= next_entry(token_ptr_q);
      end
      if (me_sf_release) begin
        release_ptr_q <= next_entry(release_ptr_q);
      end
    end
  end

  // motion read port, two cycles from request to samples
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      me_read_valid_q <= 1'b0;
    end else begin
      me_read_valid_q <= me_sf_rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (me_sf_rd_en) begin
      me_entry_q <= me_read_entry;
    end
    if (me_read_valid_q) begin
      me_samples_q <= me_row_data;
    end
  end

  assign sf_me_rd_samples = me_samples_q;

endmodule
