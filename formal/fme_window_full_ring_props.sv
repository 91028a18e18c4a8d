module fme_window_full_ring_props
  import fme_pkg::*;
  import fme_window_pkg::*;
#(
    parameter int READ_RUN = 0,
    parameter bit ROW_STEP = 1'b0,
    parameter int WAIT_LIMIT = FULL_DRAIN_WAIT + 3,
    localparam int PendingW = $clog2(FULL_BUFFER_BEATS + 3) + 1,
    localparam int RunW = $clog2(READ_RUN + 2) + 1,
    localparam int WaitW = $clog2(WAIT_LIMIT + 2) + 1
) (
    input logic                               clk,
    input logic                               ring_push_valid,
    input full_write_t                        ring_push,
    input logic        [FULL_BANKS-1:0]       ring_rd_en,
    input logic        [FULL_BANKS-1:0][FULL_ADDR_W-1:0] ring_rd_addr
);

  logic                            rst_n;
  // Bank commands are cut away, so only the control of the write side is kept.
  full_bank_cmd_t [FULL_BANKS-1:0] ring_cmd;
  word_t                           ring_wdata;
  logic                            ring_push_room;
  logic                            ring_written;
  logic                            ring_drain;
  logic                            ring_item_landed;
  logic                            ring_read_hold;
  logic           [  PendingW-1:0] pending_q;
  logic           [      RunW-1:0] run_q;
  logic           [     WaitW-1:0] wait_q;
  logic           [FULL_BANKS-1:0] read_last_q;
  logic                            hold_last_q;
  logic                            read_span_ok;

  // reset in the first cycle only
  logic                            reset_done_q = 1'b0;

  always @(posedge clk) begin
    reset_done_q <= 1'b1;
  end

  assign rst_n = reset_done_q;

  fme_window_full_write #(
      .MAX_WIDTH(1920)
  ) u_ring (
      .clk             (clk),
      .rst_n           (rst_n),
      .ring_push_valid (ring_push_valid),
      .ring_push       (ring_push),
      .ring_rd_en      (ring_rd_en),
      .ring_rd_addr    (ring_rd_addr),
      .ring_cmd        (ring_cmd),
      .ring_wdata      (ring_wdata),
      .ring_push_room  (ring_push_room),
      .ring_written    (ring_written),
      .ring_drain      (ring_drain),
      .ring_item_landed(ring_item_landed),
      .ring_read_hold  (ring_read_hold)
  );

  // A row read touches at most six neighbouring banks, and the next row of a run
  // turns the banks by two.
  always_comb begin
    read_span_ok = 1'b0;
    for (int first = 0; first < FULL_BANKS; first++) begin
      logic [2*FULL_BANKS-1:0] span;
      span = (2 * FULL_BANKS)'(6'h3f) << first;
      if ((ring_rd_en & ~(span[FULL_BANKS-1:0] | span[2*FULL_BANKS-1:FULL_BANKS])) == '0) begin
        read_span_ok = 1'b1;
      end
    end
  end

  logic [WRITE_STAGES-1:0] drain_last_q;

  always @(posedge clk) begin
    read_last_q  <= ring_rd_en;
    hold_last_q  <= rst_n && ring_read_hold;
    drain_last_q <= rst_n ? {drain_last_q[WRITE_STAGES-2:0], ring_drain} : '0;
  end

  // walker credits, the window's hold and, where a task sets READ_RUN, reader runs
  always @(posedge clk) begin
    if (!rst_n) begin
      assume (!ring_push_valid);
      assume (ring_rd_en == '0);
    end else begin
      if (ring_push_valid) begin
        assume (ring_push_room);
      end
      if (hold_last_q) begin
        assume (ring_rd_en == '0);
      end
      if (READ_RUN != 0 && run_q == RunW'(READ_RUN)) begin
        assume (ring_rd_en == '0);
      end
      if (ROW_STEP) begin
        assume (read_span_ok);
        if (read_last_q != '0 && ring_rd_en != '0) begin
          assume (ring_rd_en == {read_last_q[FULL_BANKS-3:0], read_last_q[FULL_BANKS-1-:2]});
        end
      end
    end
  end

  // beats held, consecutive read cycles up to READ_RUN, cycles waited
  always @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
      run_q     <= '0;
      wait_q    <= '0;
    end else begin
      pending_q <= pending_q + PendingW'(ring_push_valid) - PendingW'(ring_drain);
      if (ring_rd_en == '0) begin
        run_q <= '0;
      end else if (run_q != RunW'(READ_RUN)) begin
        run_q <= run_q + 1'b1;
      end
      wait_q <= (pending_q != '0 && !ring_drain) ? wait_q + 1'b1 : '0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (ring_drain) begin
        assert (pending_q != '0);
      end
      assert (pending_q <= PendingW'(FULL_BUFFER_BEATS + 2));
      assert (wait_q <= WaitW'(WAIT_LIMIT));
      // the write stage keeps every drain and never meets a read at its bank
      assert (ring_written == drain_last_q[WRITE_STAGES-1]);
      for (int bank = 0; bank < FULL_BANKS; bank++) begin
        if (ring_cmd[bank].we) begin
          assert (ring_cmd[bank].en && !read_last_q[bank]);
        end
        if (read_last_q[bank]) begin
          assert (ring_cmd[bank].en && !ring_cmd[bank].we);
        end
      end
      // the motion search's runs never raise the hold
      if (READ_RUN != 0 && READ_RUN < FULL_DRAIN_WAIT) begin
        assert (!ring_read_hold);
      end
    end
  end

endmodule
