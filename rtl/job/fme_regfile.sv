module fme_regfile
  import fme_pkg::*;
  import fme_job_pkg::*;
#(
    parameter int CONTEXTS = 8,
    parameter int ENGINES = 4,
    parameter int MAX_WIDTH = 3840,
    parameter int MAX_HEIGHT = 2160
) (
    input logic clk,
    input logic rst_n,

    // register port
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [ REG_STRB_W-1:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    // register bus to the job unit
    output logic                  reg_job_req_valid,
    output logic                  reg_job_req_write,
    output logic [REG_ADDR_W-1:0] reg_job_req_addr,
    output logic [REG_DATA_W-1:0] reg_job_req_wdata,
    output logic [REG_STRB_W-1:0] reg_job_req_wstrb,
    input  logic                  job_reg_req_ready,
    input  logic                  job_reg_rsp_valid,
    input  logic [REG_DATA_W-1:0] job_reg_rsp_rdata,

    // global controls and completion queue
    output logic                                 reg_job_enable,
    output logic                                 reg_job_cpl_pop,
    input  logic                                 job_reg_cpl_valid,
    input  completion_t                          job_reg_cpl_entry,
    input  logic        [COMPLETION_COUNT_W-1:0] job_reg_cpl_count,
    input  logic                                 job_reg_cpl_error,
    input  logic                                 job_reg_abort_done,
    input  logic                                 job_reg_commit_reject,

    // counter events
    input logic job_busy,
    input logic job_ctu_done,
    input logic axi_cnt_rd_beat,
    input logic axi_cnt_wr_beat,

    output logic irq
);

  localparam logic [REG_ADDR_W-1:0] RegId = 16'h000;
  localparam logic [REG_ADDR_W-1:0] RegBuild = 16'h004;
  localparam logic [REG_ADDR_W-1:0] RegMaxSize = 16'h008;
  localparam logic [REG_ADDR_W-1:0] RegCtrl = 16'h010;
  localparam logic [REG_ADDR_W-1:0] RegStatus = 16'h014;
  localparam logic [REG_ADDR_W-1:0] RegIrqStatus = 16'h018;
  localparam logic [REG_ADDR_W-1:0] RegIrqEnable = 16'h01C;
  localparam logic [REG_ADDR_W-1:0] RegCplCount = 16'h020;
  localparam logic [REG_ADDR_W-1:0] RegCplWord = 16'h024;
  localparam logic [REG_ADDR_W-1:0] RegCplPoc = 16'h028;
  localparam logic [REG_ADDR_W-1:0] RegCplCycles = 16'h02C;
  localparam logic [REG_ADDR_W-1:0] RegCplPop = 16'h030;
  localparam logic [REG_ADDR_W-1:0] RegCntRdBeats = 16'h040;
  localparam logic [REG_ADDR_W-1:0] RegCntWrBeats = 16'h044;
  localparam logic [REG_ADDR_W-1:0] RegCntCycles = 16'h048;
  localparam logic [REG_ADDR_W-1:0] RegCntBusy = 16'h04C;
  localparam logic [REG_ADDR_W-1:0] RegCntCtus = 16'h050;
  localparam logic [REG_ADDR_W-1:0] RegCntClear = 16'h05C;

  localparam logic [REG_DATA_W-1:0] IdValue = 32'h464D_4531;
  localparam logic [REG_DATA_W-1:0] BuildValue = {16'b0, 8'(ENGINES), 8'(CONTEXTS)};
  localparam logic [REG_DATA_W-1:0] MaxSizeValue = {16'(MAX_HEIGHT), 16'(MAX_WIDTH)};
  localparam logic [REG_ADDR_W:0] ContextEnd =
      (REG_ADDR_W + 1)'(CTX_REGION_BASE) + (REG_ADDR_W + 1)'(CONTEXTS << CTX_REGION_SHIFT);
  localparam int IrqBits = 4;
  localparam logic [1:0] RespOkay = 2'b00;

  typedef enum logic [2:0] {
    COUNTER_RD_BEATS,
    COUNTER_WR_BEATS,
    COUNTER_CYCLES,
    COUNTER_BUSY,
    COUNTER_CTUS
  } counter_e;
  localparam int CounterCount = 5;

  logic live;

  // write channel
  logic aw_held_q;
  logic [REG_ADDR_W-1:0] aw_addr_q;
  logic aw_fire;
  logic w_held_q;
  logic [REG_DATA_W-1:0] w_data_q;
  logic [REG_STRB_W-1:0] w_strb_q;
  logic w_fire;
  logic w_forward;
  logic write_done;
  logic bvalid_q;

  // read channel
  logic ar_held_q;
  logic [REG_ADDR_W-1:0] ar_addr_q;
  logic ar_fire;
  logic ar_forward;
  logic read_request;
  logic read_wait_q;
  logic rvalid_q;
  logic [REG_DATA_W-1:0] rdata_q;
  logic [REG_DATA_W-1:0] global_rdata;
  logic write_request;

  // global registers
  logic enable_q;
  logic [IrqBits-1:0] irq_event_q;
  logic [IrqBits-1:0] irq_enable_q;
  logic [IrqBits-1:0] irq_status;
  logic cpl_valid_q;
  logic [CounterCount-1:0][31:0] counter_q;
  logic [CounterCount-1:0] counter_event;
  logic global_write;

  function automatic logic in_context_region(input logic [REG_ADDR_W-1:0] address);
    return (address >= CTX_REGION_BASE) && ((REG_ADDR_W + 1)'(address) < ContextEnd);
  endfunction

  // Protection bits are ignored, and so are the byte offsets because registers are
  // word aligned.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [9:0] ignored_bits;
  /* verilator lint_on UNUSEDSIGNAL */
  assign ignored_bits = {s_axil_awprot, s_axil_arprot, s_axil_awaddr[1:0], s_axil_araddr[1:0]};

  // Ports open in the first cycle after reset, so the reset itself gates every ready and
  // valid that idle flops would otherwise raise.
  assign live = rst_n;

  // Write address and data are each held in a register, so neither ready waits on a
  // valid or on the job unit. The pair leaves once both are held.
  assign s_axil_awready = live && !aw_held_q && !bvalid_q;
  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign s_axil_wready = live && !w_held_q && !bvalid_q;
  assign w_fire = s_axil_wvalid && s_axil_wready;
  assign w_forward = in_context_region(aw_addr_q);

  // A read goes to the job unit ahead of a write in the same cycle, so it sees the old
  // value.
  assign read_request = ar_held_q && ar_forward && !read_wait_q;
  assign write_request = aw_held_q && w_held_q && w_forward && !read_request && !read_wait_q;
  assign global_write = aw_held_q && w_held_q && !w_forward;
  assign write_done = global_write || (write_request && job_reg_req_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      aw_addr_q <= '0;
      w_held_q  <= 1'b0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
      bvalid_q  <= 1'b0;
    end else begin
      if (aw_fire) begin
        aw_held_q <= 1'b1;
        aw_addr_q <= {s_axil_awaddr[REG_ADDR_W-1:2], 2'b00};
      end else if (write_done) begin
        aw_held_q <= 1'b0;
      end
      if (w_fire) begin
        w_held_q <= 1'b1;
        w_data_q <= s_axil_wdata;
        w_strb_q <= s_axil_wstrb;
      end else if (write_done) begin
        w_held_q <= 1'b0;
      end
      if (write_done) begin
        bvalid_q <= 1'b1;
      end else if (s_axil_bready) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  assign s_axil_bvalid = bvalid_q;
  assign s_axil_bresp = RespOkay;

  // read address
  assign s_axil_arready = live && !ar_held_q && !rvalid_q;
  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign ar_forward = in_context_region(ar_addr_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held_q   <= 1'b0;
      ar_addr_q   <= '0;
      read_wait_q <= 1'b0;
      rvalid_q    <= 1'b0;
      rdata_q     <= '0;
    end else begin
      if (ar_fire) begin
        ar_held_q <= 1'b1;
        ar_addr_q <= {s_axil_araddr[REG_ADDR_W-1:2], 2'b00};
      end
      if (ar_held_q && !ar_forward) begin
        ar_held_q <= 1'b0;
        rvalid_q  <= 1'b1;
        rdata_q   <= global_rdata;
      end
      if (read_request && job_reg_req_ready) begin
        read_wait_q <= 1'b1;
      end
      if (read_wait_q && job_reg_rsp_valid) begin
        read_wait_q <= 1'b0;
        ar_held_q   <= 1'b0;
        rvalid_q    <= 1'b1;
        rdata_q     <= job_reg_rsp_rdata;
      end
      if (rvalid_q && s_axil_rready) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  assign s_axil_rvalid = rvalid_q;
  assign s_axil_rdata = rdata_q;
  assign s_axil_rresp = RespOkay;

  // register bus
  assign reg_job_req_valid = read_request || write_request;
  assign reg_job_req_write = !read_request;
  assign reg_job_req_addr = read_request ? ar_addr_q : aw_addr_q;
  assign reg_job_req_wdata = w_data_q;
  assign reg_job_req_wstrb = w_strb_q;

  // global register reads
  // The interrupt takes the queue's valid through a register, so the line never follows
  // a job unit output combinationally.
  assign irq_status = {irq_event_q[3:1], cpl_valid_q};

  always_comb begin
    global_rdata = '0;
    unique case (ar_addr_q)
      RegId: global_rdata = IdValue;
      RegBuild: global_rdata = BuildValue;
      RegMaxSize: global_rdata = MaxSizeValue;
      RegCtrl: global_rdata = REG_DATA_W'(enable_q);
      RegStatus: global_rdata = REG_DATA_W'({job_reg_cpl_valid, job_busy});
      RegIrqStatus: global_rdata = REG_DATA_W'(irq_status);
      RegIrqEnable: global_rdata = REG_DATA_W'(irq_enable_q);
      RegCplCount: global_rdata = REG_DATA_W'(job_reg_cpl_count);
      RegCplWord: begin
        if (job_reg_cpl_valid) begin
          global_rdata = {
            1'b1,
            3'b0,
            job_reg_cpl_entry.ctus_done,
            8'b0,
            job_reg_cpl_entry.status,
            1'b0,
            job_reg_cpl_entry.ctx
          };
        end
      end
      RegCplPoc: global_rdata = job_reg_cpl_valid ? job_reg_cpl_entry.poc : '0;
      RegCplCycles: global_rdata = job_reg_cpl_valid ? job_reg_cpl_entry.cycles : '0;
      RegCntRdBeats: global_rdata = counter_q[COUNTER_RD_BEATS];
      RegCntWrBeats: global_rdata = counter_q[COUNTER_WR_BEATS];
      RegCntCycles: global_rdata = counter_q[COUNTER_CYCLES];
      RegCntBusy: global_rdata = counter_q[COUNTER_BUSY];
      RegCntCtus: global_rdata = counter_q[COUNTER_CTUS];
      default: global_rdata = '0;
    endcase
  end

  // control, interrupt status and enables
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q     <= 1'b0;
      irq_event_q  <= '0;
      irq_enable_q <= '0;
      cpl_valid_q  <= 1'b0;
    end else begin
      cpl_valid_q <= job_reg_cpl_valid;
      if (global_write && (aw_addr_q == RegCtrl) && w_strb_q[0]) begin
        enable_q <= w_data_q[0];
      end
      if (global_write && (aw_addr_q == RegIrqEnable) && w_strb_q[0]) begin
        irq_enable_q <= w_data_q[IrqBits-1:0];
      end
      if (global_write && (aw_addr_q == RegIrqStatus) && w_strb_q[0]) begin
        irq_event_q <= irq_event_q & ~{w_data_q[IrqBits-1:1], 1'b0};
      end
      if (job_reg_cpl_error) begin
        irq_event_q[1] <= 1'b1;
      end
      if (job_reg_abort_done) begin
        irq_event_q[2] <= 1'b1;
      end
      if (job_reg_commit_reject) begin
        irq_event_q[3] <= 1'b1;
      end
    end
  end

  assign reg_job_enable                  = enable_q;
  assign reg_job_cpl_pop                 = global_write && (aw_addr_q == RegCplPop);
  assign irq                             = |(irq_status & irq_enable_q);

  // counters, a clear wins over an event in the same cycle
  assign counter_event[COUNTER_RD_BEATS] = axi_cnt_rd_beat;
  assign counter_event[COUNTER_WR_BEATS] = axi_cnt_wr_beat;
  assign counter_event[COUNTER_CYCLES]   = 1'b1;
  assign counter_event[COUNTER_BUSY]     = job_busy;
  assign counter_event[COUNTER_CTUS]     = job_ctu_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_q <= '0;
    end else begin
      for (int k = 0; k < CounterCount; k++) begin
        if (global_write && (aw_addr_q == RegCntClear)) begin
          counter_q[k] <= '0;
        end else if (counter_event[k]) begin
          counter_q[k] <= counter_q[k] + 1'b1;
        end
      end
    end
  end

endmodule
