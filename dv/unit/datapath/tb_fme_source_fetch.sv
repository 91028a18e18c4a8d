module tb_fme_source_fetch;
  import fme_pkg::*;

  localparam int MaxWidth = 1920;
  localparam int MaxHeight = 1080;
  localparam int PictureCount = 4;
  localparam int CycleLimit = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awvalid;
  logic awready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  logic [RD_CLIENT_COUNT-1:0] rd_req_valid;
  logic [RD_CLIENT_COUNT-1:0] rd_req_ready;
  rd_req_t [RD_CLIENT_COUNT-1:0] rd_req;
  logic [RD_CLIENT_COUNT-1:0] rd_beat_valid;
  rd_beat_t [RD_CLIENT_COUNT-1:0] rd_beat;
  logic wr_aw_valid;
  logic wr_aw_ready;
  logic [AXI_ID_W-1:0] wr_aw_id;
  axi_addr_t wr_aw_addr;
  logic [BURST_LEN_W-1:0] wr_aw_len;
  logic wr_w_valid;
  logic wr_w_ready;
  logic [AXI_DATA_W-1:0] wr_w_data;
  logic wr_w_last;
  logic wr_b_valid;
  logic [AXI_ID_W-1:0] wr_b_id;
  logic wr_b_err;
  logic axi_cnt_rd_beat;
  logic axi_cnt_wr_beat;

  fme_axi_manager u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_awid(awid),
      .m_axi_awaddr(awaddr),
      .m_axi_awlen(awlen),
      .m_axi_awsize(awsize),
      .m_axi_awburst(awburst),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_wdata(wdata),
      .m_axi_wstrb(wstrb),
      .m_axi_wlast(wlast),
      .m_axi_wvalid(wvalid),
      .m_axi_wready(wready),
      .m_axi_bid(bid),
      .m_axi_bresp(bresp),
      .m_axi_bvalid(bvalid),
      .m_axi_bready(bready),
      .m_axi_arid(arid),
      .m_axi_araddr(araddr),
      .m_axi_arlen(arlen),
      .m_axi_arsize(arsize),
      .m_axi_arburst(arburst),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rid(rid),
      .m_axi_rdata(rdata),
      .m_axi_rresp(rresp),
      .m_axi_rlast(rlast),
      .m_axi_rvalid(rvalid),
      .m_axi_rready(rready),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_ready),
      .rd_req(rd_req),
      .rd_beat_valid(rd_beat_valid),
      .rd_beat(rd_beat),
      .wr_aw_valid(wr_aw_valid),
      .wr_aw_ready(wr_aw_ready),
      .wr_aw_id(wr_aw_id),
      .wr_aw_addr(wr_aw_addr),
      .wr_aw_len(wr_aw_len),
      .wr_w_valid(wr_w_valid),
      .wr_w_ready(wr_w_ready),
      .wr_w_data(wr_w_data),
      .wr_w_last(wr_w_last),
      .wr_b_valid(wr_b_valid),
      .wr_b_id(wr_b_id),
      .wr_b_err(wr_b_err),
      .axi_cnt_rd_beat(axi_cnt_rd_beat),
      .axi_cnt_wr_beat(axi_cnt_wr_beat)
  );

  fme_tb_axi_memory #(
      .READY_PERCENT (70),
      .RVALID_PERCENT(80)
  ) u_memory (
      .clk(clk),
      .rst_n(rst_n),
      .awid(awid),
      .awaddr(awaddr),
      .awlen(awlen),
      .awvalid(awvalid),
      .awready(awready),
      .wdata(wdata),
      .wlast(wlast),
      .wvalid(wvalid),
      .wready(wready),
      .bid(bid),
      .bresp(bresp),
      .bvalid(bvalid),
      .bready(bready),
      .arid(arid),
      .araddr(araddr),
      .arlen(arlen),
      .arvalid(arvalid),
      .arready(arready),
      .rid(rid),
      .rdata(rdata),
      .rresp(rresp),
      .rlast(rlast),
      .rvalid(rvalid),
      .rready(rready)
  );


  slot_t [SLOT_COUNT-1:0] job_slot_cfg;
  slot_state_t [SLOT_COUNT-1:0] job_slot_state;
  logic job_sf_pic_valid;
  logic job_sf_pic_ready;
  logic [SLOT_W-1:0] job_sf_pic_slot;
  logic sf_job_ctu_start_valid;
  logic [SLOT_W-1:0] sf_job_ctu_start_slot;
  logic [CTU_INDEX_W-1:0] sf_job_ctu_start_index;
  logic sf_job_pic_started_valid;
  logic [SLOT_W-1:0] sf_job_pic_started_slot;
  logic sf_job_err_valid;
  logic [SLOT_W-1:0] sf_job_err_slot;
  logic [SLOT_COUNT-1:0] sf_job_slot_reading;
  logic sf_ana_row_valid;
  logic sf_ana_row_ready;
  src_row_t sf_ana_row;
  logic sf_me_token_valid;
  logic sf_me_token_ready;
  me_token_t sf_me_token;
  logic me_sf_rd_en;
  logic [SRC_ENTRY_W-1:0] me_sf_rd_entry;
  logic [5:0] me_sf_rd_row;
  logic [CTU_SIZE-1:0][SAMPLE_W-1:0] sf_me_rd_samples;
  logic me_sf_release;

  assign wr_aw_valid = 1'b0;
  assign wr_w_valid = 1'b0;
  assign wr_aw_id = '0;
  assign wr_aw_addr = '0;
  assign wr_aw_len = '0;
  assign wr_w_data = '0;
  assign wr_w_last = 1'b0;
  assign rd_req_valid[0] = 1'b0;
  assign rd_req_valid[3:2] = '0;
  assign rd_req[0] = '0;
  assign rd_req[3:2] = '0;

  fme_source_fetch #(
      .MAX_WIDTH (MaxWidth),
      .MAX_HEIGHT(MaxHeight)
  ) u_source (
      .clk(clk),
      .rst_n(rst_n),
      .job_slot_cfg(job_slot_cfg),
      .job_slot_state(job_slot_state),
      .job_sf_pic_valid(job_sf_pic_valid),
      .job_sf_pic_ready(job_sf_pic_ready),
      .job_sf_pic_slot(job_sf_pic_slot),
      .sf_job_ctu_start_valid(sf_job_ctu_start_valid),
      .sf_job_ctu_start_slot(sf_job_ctu_start_slot),
      .sf_job_ctu_start_index(sf_job_ctu_start_index),
      .sf_job_pic_started_valid(sf_job_pic_started_valid),
      .sf_job_pic_started_slot(sf_job_pic_started_slot),
      .sf_job_err_valid(sf_job_err_valid),
      .sf_job_err_slot(sf_job_err_slot),
      .sf_job_slot_reading(sf_job_slot_reading),
      .sf_rd_req_valid(rd_req_valid[RD_CLIENT_SOURCE]),
      .sf_rd_req_ready(rd_req_ready[RD_CLIENT_SOURCE]),
      .sf_rd_req(rd_req[RD_CLIENT_SOURCE]),
      .sf_rd_beat_valid(rd_beat_valid[RD_CLIENT_SOURCE]),
      .sf_rd_beat(rd_beat[RD_CLIENT_SOURCE]),
      .sf_ana_row_valid(sf_ana_row_valid),
      .sf_ana_row_ready(sf_ana_row_ready),
      .sf_ana_row(sf_ana_row),
      .sf_me_token_valid(sf_me_token_valid),
      .sf_me_token_ready(sf_me_token_ready),
      .sf_me_token(sf_me_token),
      .me_sf_rd_en(me_sf_rd_en),
      .me_sf_rd_entry(me_sf_rd_entry),
      .me_sf_rd_row(me_sf_rd_row),
      .sf_me_rd_samples(sf_me_rd_samples),
      .me_sf_release(me_sf_release)
  );

  // pictures: slot, size, limit, error CTU (-1 for none) and error beat
  // Picture 0 fails the first beat read after reset, which error state left set by reset
  // would hide.
  int pic_slot[PictureCount] = '{1, 2, 0, 3};
  int pic_width[PictureCount] = '{200, 200, 64, 176};
  int pic_height[PictureCount] = '{120, 120, 64, 72};
  int pic_limit[PictureCount] = '{-1, -1, -1, 4};
  int pic_error_ctu[PictureCount] = '{0, 2, -1, -1};
  int pic_error_beat[PictureCount] = '{0, 21, 0, 0};
  int pixels[SLOT_COUNT][128][256];

  typedef struct {
    int slot;
    int index;
    int cx;
    int cy;
  } ctu_t;

  int last_started_slot = -1;
  int last_started_index = -1;
  ctu_t row_expect[$];
  ctu_t token_expect[$];
  ctu_t start_expect[$];
  ctu_t held[$];
  int held_entry[$];
  int errors = 0;
  int rows_seen = 0;
  int row_in_ctu = 0;
  int tokens_seen = 0;
  int reads_checked = 0;
  int pics_started = 0;
  int errs_seen = 0;
  int errs_expected = 0;
  int slot_errs[SLOT_COUNT] = '{default: 0};
  int slot_started[SLOT_COUNT] = '{default: 0};
  int ctus_expected = 0;
  int bursts_expected = 0;
  int bursts_seen = 0;
  longint unsigned cycle = 0;

  // clamped source of the algorithm specification
  function automatic int source(int slot, int cx, int cy, int i, int j);
    int picture;
    int x;
    int y;
    picture = slot_picture(slot);
    x = 64 * cx + j;
    y = 64 * cy + i;
    if (x > pic_width[picture] - 1) x = pic_width[picture] - 1;
    if (y > pic_height[picture] - 1) y = pic_height[picture] - 1;
    return pixels[slot][y][x];
  endfunction

  function automatic int slot_picture(int slot);
    for (int picture = 0; picture < PictureCount; picture++)
    if (pic_slot[picture] == slot) return picture;
    return 0;
  endfunction

  function automatic int decimated(int slot, int cx, int cy, int i, int j);
    int sum;
    sum = 8;
    for (int a = 0; a < 4; a++)
    for (int b = 0; b < 4; b++) sum += source(slot, cx, cy, 4 * i + a, 4 * j + b);
    return sum >> 4;
  endfunction

  // memory image: tiles of 16-bit samples, random past the edges
  initial begin
    for (int picture = 0; picture < PictureCount; picture++) begin
      int slot;
      int cols;
      int rows;
      longint unsigned base;
      slot = pic_slot[picture];
      cols = (pic_width[picture] + 63) / 64;
      rows = (pic_height[picture] + 63) / 64;
      base = 64'h30_0000_0000 + longint'(slot) * 64'h40_0000 + longint'($urandom_range(255)) * 512;
      for (int y = 0; y < 128; y++)
      for (int x = 0; x < 256; x++) pixels[slot][y][x] = $urandom_range(1023);
      job_slot_cfg[slot] = '0;
      job_slot_cfg[slot].src_addr = base;
      job_slot_cfg[slot].cfg.width = PIC_DIM_W'(pic_width[picture]);
      job_slot_cfg[slot].cfg.height = PIC_DIM_W'(pic_height[picture]);
      job_slot_cfg[slot].ctu_cols = CTU_COORD_W'(cols);
      job_slot_cfg[slot].ctu_rows = CTU_COORD_W'(rows);
      job_slot_cfg[slot].ctu_count = CTU_COUNT_W'(cols * rows);
      job_slot_state[slot] = '0;
      job_slot_state[slot].busy = 1'b1;
      job_slot_state[slot].ctu_limit = CTU_COUNT_W'((pic_limit[picture] < 0) ? cols * rows : pic_limit[picture]);
      for (int ty = 0; ty < rows; ty++) begin
        for (int tx = 0; tx < cols; tx++) begin
          longint unsigned tile;
          tile = base + 8192 * longint'(ty * cols + tx);
          for (int y = 0; y < 64; y++) begin
            for (int quarter = 0; quarter < 4; quarter++) begin
              logic [AXI_DATA_W-1:0] value;
              for (int sample = 0; sample < 16; sample ++) begin
                int x;
                x = 64 * tx + 16 * quarter + sample;
                if (x < pic_width[picture] && 64 * ty + y < pic_height[picture]) begin
                  value[16*sample+:16] = 16'(pixels[slot][64*ty+y][x]);
                end else begin
                  value[16*sample+:16] = 16'($urandom());
                end
              end
              if (64 * ty + y < pic_height[picture])
                u_memory.write_line(tile + 128 * y + 32 * quarter, value);
            end
          end
          if (pic_error_ctu[picture] == ty * cols + tx)
            u_memory.mark_error(tile + 32 * longint'(pic_error_beat[picture]));
        end
      end
    end
  end

  // picture queue
  initial begin
    foreach (pic_error_ctu[picture]) if (pic_error_ctu[picture] >= 0) errs_expected++;
    job_sf_pic_valid = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    for (int picture = 0; picture < PictureCount; picture++) begin
      @(posedge clk);
      job_sf_pic_valid <= 1'b1;
      job_sf_pic_slot  <= SLOT_W'(pic_slot[picture]);
      @(posedge clk);
      while (!job_sf_pic_ready) @(posedge clk);
      job_sf_pic_valid <= 1'b0;
    end
  end

  // expected CTU order, with the limit the job would set after an error
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (sf_job_ctu_start_valid) begin
        ctu_t ctu;
        int   picture;
        picture = slot_picture(int'(sf_job_ctu_start_slot));
        ctu.slot = int'(sf_job_ctu_start_slot);
        ctu.index = int'(sf_job_ctu_start_index);
        ctu.cx = ctu.index % ((pic_width[picture] + 63) / 64);
        ctu.cy = ctu.index / ((pic_width[picture] + 63) / 64);
        if (ctu.index >= int'(job_slot_state[ctu.slot].ctu_limit)) begin
          $error("tb: CTU %0d of slot %0d started at or past the limit", ctu.index, ctu.slot);
          errors++;
        end
        row_expect.push_back(ctu);
        token_expect.push_back(ctu);
        ctus_expected++;
        slot_started[ctu.slot]++;
        bursts_expected += ((pic_height[picture] - 64 * ctu.cy > 64) ? 64 : pic_height[picture] - 64 * ctu.cy) / 4;
      end
      // The start of this edge is already in the queues, so count_started counts a start
      // in the same cycle as the error.
      if (sf_job_err_valid) begin
        int picture;
        int slot;
        slot = int'(sf_job_err_slot);
        picture = slot_picture(slot);
        errs_seen++;
        slot_errs[slot]++;
        if (pic_slot[picture] != slot || pic_error_ctu[picture] < 0 || slot_errs[slot] > 1) begin
          $error("tb: unexpected read error %0d for slot %0d", slot_errs[slot], slot);
          errors++;
        end else if (count_started(slot) <= pic_error_ctu[picture]) begin
          $error("tb: read error reported for slot %0d before its CTU %0d started", slot,
                 pic_error_ctu[picture]);
          errors++;
        end
        job_slot_state[slot].failed <= 1'b1;
        job_slot_state[slot].ctu_limit <= CTU_COUNT_W'(count_started(slot));
      end
      if (sf_job_pic_started_valid) pics_started++;
      if (arvalid && arready) bursts_seen++;
    end
  end

  function automatic int count_started(int slot);
    int count;
    count = 0;
    foreach (row_expect[index])
    if (row_expect[index].slot == slot) count = row_expect[index].index + 1;
    foreach (token_expect[index])
    if (token_expect[index].slot == slot && token_expect[index].index + 1 > count)
      count = token_expect[index].index + 1;
    foreach (held[index])
    if (held[index].slot == slot && held[index].index + 1 > count) count = held[index].index + 1;
    if (last_started_slot == slot && last_started_index + 1 > count) count = last_started_index + 1;
    return count;
  endfunction


  always @(posedge clk) begin
    if (rst_n && sf_job_ctu_start_valid) begin
      last_started_slot  = int'(sf_job_ctu_start_slot);
      last_started_index = int'(sf_job_ctu_start_index);
    end
  end

  // analysis consumer with random backpressure
  always @(posedge clk) begin
    if (!rst_n) begin
      sf_ana_row_ready <= 1'b0;
    end else begin
      if (sf_ana_row_valid && sf_ana_row_ready) begin
        ctu_t head;
        head = row_expect[0];
        if (int'(sf_ana_row.tag.slot) != head.slot || int'(sf_ana_row.tag.index) != head.index
            || int'(sf_ana_row.tag.cx) != head.cx || int'(sf_ana_row.tag.cy) != head.cy
            || int'(sf_ana_row.row) != row_in_ctu) begin
          $error("tb: row %0d of slot %0d CTU %0d has tag %p", row_in_ctu, head.slot, head.index,
                 sf_ana_row.tag);
          errors++;
        end
        for (int j = 0; j < 64; j++) begin
          if (int'(sf_ana_row.samples[j]) != source(
                  head.slot, head.cx, head.cy, row_in_ctu, j
              )) begin
            $error("tb: slot %0d CTU %0d row %0d column %0d is %0d, expected %0d", head.slot,
                   head.index, row_in_ctu, j, sf_ana_row.samples[j], source(
                   head.slot, head.cx, head.cy, row_in_ctu, j));
            errors++;
          end
        end
        rows_seen++;
        row_in_ctu++;
        if (row_in_ctu == 64) begin
          row_in_ctu = 0;
          void'(row_expect.pop_front());
        end
      end
      sf_ana_row_ready <= ($urandom_range(99) < 60);
    end
  end

  // motion search model: takes tokens, reads rows with a fixed latency, releases the oldest
  logic [CTU_SIZE-1:0][SAMPLE_W-1:0] read_expect[3];
  bit read_pending[3];
  int reads_left;
  int release_wait;

  always @(posedge clk) begin
    if (!rst_n) begin
      sf_me_token_ready <= 1'b0;
      me_sf_rd_en <= 1'b0;
      me_sf_release <= 1'b0;
      reads_left   = 0;
      release_wait = 0;
      read_pending = '{0, 0, 0};
    end else begin
      // check the read issued three edges ago
      if (read_pending[2]) begin
        if (sf_me_rd_samples !== read_expect[2]) begin
          $error("tb: motion read returned wrong samples");
          errors++;
        end
        reads_checked++;
      end
      read_pending[2] = read_pending[1];
      read_expect[2]  = read_expect[1];
      read_pending[1] = read_pending[0];
      read_expect[1]  = read_expect[0];
      read_pending[0] = 1'b0;

      me_sf_release <= 1'b0;
      if (sf_me_token_valid && sf_me_token_ready) begin
        ctu_t head;
        head = token_expect.pop_front();
        if (int'(sf_me_token.tag.slot) != head.slot || int'(sf_me_token.tag.index) != head.index) begin
          $error("tb: token for slot %0d CTU %0d, expected slot %0d CTU %0d", sf_me_token.tag.slot,
                 sf_me_token.tag.index, head.slot, head.index);
          errors++;
        end
        for (int i = 0; i < 16; i++) begin
          for (int j = 0; j < 16; j++) begin
            if (int'(sf_me_token.dec_tile[i][j]) != decimated(
                    head.slot, head.cx, head.cy, i, j
                )) begin
              $error("tb: slot %0d CTU %0d decimated (%0d, %0d) is %0d, expected %0d", head.slot,
                     head.index, i, j, sf_me_token.dec_tile[i][j], decimated(head.slot, head.cx,
                                                                             head.cy, i, j));
              errors++;
            end
          end
        end
        held.push_back(head);
        held_entry.push_back(int'(sf_me_token.entry));
        tokens_seen++;
        if (held.size() == 1) reads_left = 40;
      end
      sf_me_token_ready <= (held.size() + ((sf_me_token_valid && sf_me_token_ready) ? 1 : 0) < 2)
          && ($urandom_range(
          99
      ) < 50);

      me_sf_rd_en <= 1'b0;
      if (held.size() > 0 && reads_left > 0 && $urandom_range(99) < 70) begin
        int row;
        row = $urandom_range(63);
        me_sf_rd_en <= 1'b1;
        me_sf_rd_entry <= SRC_ENTRY_W'(held_entry[0]);
        me_sf_rd_row <= 6'(row);
        for (int j = 0; j < 64; j++)
        read_expect[0][j] = SAMPLE_W'(source(held[0].slot, held[0].cx, held[0].cy, row, j));
        read_pending[0] = 1'b1;
        reads_left--;
        if (reads_left == 0) release_wait = $urandom_range(20, 3);
      end else if (held.size() > 0 && reads_left == 0) begin
        if (release_wait > 0) begin
          release_wait--;
        end else begin
          me_sf_release <= 1'b1;
          void'(held.pop_front());
          void'(held_entry.pop_front());
          if (held.size() > 0) reads_left = 40;
        end
      end
    end
  end

  initial begin
    @(posedge rst_n);
    while (cycle < CycleLimit && !(pics_started == PictureCount && row_expect.size() == 0 && token_expect.size() == 0
                                   && held.size() == 0 && ctus_expected > 0))
    @(posedge clk);
    repeat (20) @(posedge clk);
    if (cycle >= CycleLimit) begin
      $error("tb: watchdog after %0d cycles", cycle);
      errors++;
    end
    // CTUs started and errors per picture
    // A failed picture stops at the limit the job sets, which counts the CTUs fetched
    // ahead of the error, so a read error at CTU r leaves r + 1 to r + 3 CTUs.
    foreach (pic_slot[picture]) begin
      int slot;
      int count;
      int limit;
      slot  = pic_slot[picture];
      count = ((pic_width[picture] + 63) / 64) * ((pic_height[picture] + 63) / 64);
      limit = (pic_limit[picture] < 0) ? count : pic_limit[picture];
      if (pic_error_ctu[picture] >= 0) begin
        limit = int'(job_slot_state[slot].ctu_limit);
        if (limit < pic_error_ctu[picture] + 1 || limit > pic_error_ctu[picture] + 3
            || limit > count) begin
          $error("tb: slot %0d limited to %0d CTUs after a read error at CTU %0d", slot, limit,
                 pic_error_ctu[picture]);
          errors++;
        end
      end
      if (slot_started[slot] != limit) begin
        $error("tb: %0d CTUs of slot %0d started, expected %0d", slot_started[slot], slot, limit);
        errors++;
      end
      if (slot_errs[slot] != ((pic_error_ctu[picture] >= 0) ? 1 : 0)) begin
        $error("tb: %0d read errors reported for slot %0d, expected %0d", slot_errs[slot], slot,
               (pic_error_ctu[picture] >= 0) ? 1 : 0);
        errors++;
      end
    end
    // only bursts that hold rows inside the picture are read
    if (bursts_seen != bursts_expected) begin
      $error("tb: %0d read bursts, expected %0d", bursts_seen, bursts_expected);
      errors++;
    end
    if (errs_seen != errs_expected) begin
      $error("tb: %0d read errors reported, expected %0d", errs_seen, errs_expected);
      errors++;
    end
    if (sf_job_slot_reading !== '0) begin
      $error("tb: slot reading flags %b after the last CTU", sf_job_slot_reading);
      errors++;
    end
    foreach (pic_slot[picture])
    if (pic_error_ctu[picture] >= 0)
      $display("tb_fme_source_fetch: picture %0d (slot %0d) limited to %0d CTUs", picture,
               pic_slot[picture], job_slot_state[pic_slot[picture]].ctu_limit);
    $display(
        "tb_fme_source_fetch: %0d CTUs, %0d rows, %0d tokens, %0d motion reads, %0d cycles, %0d errors",
        ctus_expected, rows_seen, tokens_seen, reads_checked, cycle, errors);
    if (errors != 0) $fatal(1, "tb_fme_source_fetch: FAIL");
    $display("tb_fme_source_fetch: PASS");
    $finish;
  end

endmodule
