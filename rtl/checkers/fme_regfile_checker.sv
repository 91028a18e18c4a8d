`ifndef SYNTHESIS
module fme_regfile_checker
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
    input logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input logic [ REG_STRB_W-1:0] s_axil_wstrb,
    input logic                   s_axil_bvalid,
    input logic                   s_axil_bready,
    input logic [            1:0] s_axil_bresp,
    input logic                   s_axil_arvalid,
    input logic                   s_axil_arready,
    input logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic                   s_axil_rvalid,
    input logic                   s_axil_rready,
    input logic [AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [            1:0] s_axil_rresp,

    input logic reg_job_req_valid,
    input logic job_reg_req_ready,
    input logic job_reg_rsp_valid,
    input logic irq
);

  logic checker_aw_fire;
  logic checker_w_fire;
  logic checker_b_fire;
  logic checker_ar_fire;
  logic checker_r_fire;
  logic checker_bus_fire;
  int   checker_aw_count_q;
  int   checker_w_count_q;
  int   checker_b_count_q;
  int   checker_ar_count_q;
  int   checker_r_count_q;
  int   checker_bus_open_q;

  assign checker_aw_fire  = s_axil_awvalid && s_axil_awready;
  assign checker_w_fire   = s_axil_wvalid && s_axil_wready;
  assign checker_b_fire   = s_axil_bvalid && s_axil_bready;
  assign checker_ar_fire  = s_axil_arvalid && s_axil_arready;
  assign checker_r_fire   = s_axil_rvalid && s_axil_rready;
  assign checker_bus_fire = reg_job_req_valid && job_reg_req_ready;

  // transfers seen on each channel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checker_aw_count_q <= 0;
      checker_w_count_q  <= 0;
      checker_b_count_q  <= 0;
      checker_ar_count_q <= 0;
      checker_r_count_q  <= 0;
    end else begin
      checker_aw_count_q <= checker_aw_count_q + int'(checker_aw_fire);
      checker_w_count_q  <= checker_w_count_q + int'(checker_w_fire);
      checker_b_count_q  <= checker_b_count_q + int'(checker_b_fire);
      checker_ar_count_q <= checker_ar_count_q + int'(checker_ar_fire);
      checker_r_count_q  <= checker_r_count_q + int'(checker_r_fire);
    end
  end

  // register bus requests not yet answered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checker_bus_open_q <= 0;
    end else begin
      checker_bus_open_q <= checker_bus_open_q + int'(checker_bus_fire) - int'(job_reg_rsp_valid);
    end
  end

  // verilator lint_off SYNCASYNCNET
  // The reset is sampled on the clock below and in disable iff, which the lint tool takes
  // for a synchronous use of an asynchronous reset. The warning is waived here because
  // checkers are never synthesized.

  // Ports are checked from the first clock edge in reset, because flops hold unknown
  // values before it.
  logic checker_reset_seen_q;

  always_ff @(posedge clk) begin
    checker_reset_seen_q <= !rst_n;
  end

  always_comb begin
    if (!rst_n && checker_reset_seen_q && $time > 0) begin
      regfile_reset_quiet_a :
      assert final (!s_axil_awready && !s_axil_wready && !s_axil_bvalid && !s_axil_arready &&
                    !s_axil_rvalid && !irq)
      else $error("regfile: ready, valid or irq high in reset");
    end
  end

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // manager side held while stalled
  regfile_aw_held_a :
  assert property (s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(s_axil_awaddr))
  else $error("regfile: write address dropped or changed while stalled");

  regfile_w_held_a :
  assert property (s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ))
  else $error("regfile: write data dropped or changed while stalled");

  regfile_ar_held_a :
  assert property (s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(s_axil_araddr))
  else $error("regfile: read address dropped or changed while stalled");

  // responses held while stalled
  regfile_b_held_a :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
  else $error("regfile: write response dropped or changed while stalled");

  regfile_r_held_a :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("regfile: read response dropped or changed while stalled");

  // no response without a request, one transfer at a time
  regfile_b_after_write_a :
  assert property (s_axil_bvalid |-> (checker_b_count_q < checker_aw_count_q) &&
                   (checker_b_count_q < checker_w_count_q))
  else $error("regfile: write response without a write");

  regfile_r_after_read_a :
  assert property (s_axil_rvalid |-> checker_r_count_q < checker_ar_count_q)
  else $error("regfile: read response without a read");

  regfile_one_write_a :
  assert property ((checker_aw_count_q - checker_b_count_q <= 1) &&
                   (checker_w_count_q - checker_b_count_q <= 1))
  else $error("regfile: more than one write accepted");

  regfile_one_read_a :
  assert property (checker_ar_count_q - checker_r_count_q <= 1)
  else $error("regfile: more than one read accepted");

  regfile_b_okay_a :
  assert property (s_axil_bvalid |-> s_axil_bresp == 2'b00)
  else $error("regfile: write response other than OKAY");

  regfile_r_okay_a :
  assert property (s_axil_rvalid |-> s_axil_rresp == 2'b00)
  else $error("regfile: read response other than OKAY");

  // register bus answers every request two cycles after taking it, whatever the table
  // copy or dispatch of its context is doing
  regfile_bus_response_a :
  assert property (job_reg_rsp_valid |-> checker_bus_open_q > 0)
  else $error("regfile: register bus response without a request");

  regfile_bus_open_a :
  assert property (checker_bus_open_q <= 2)
  else $error("regfile: %0d register bus requests open", checker_bus_open_q);

  regfile_bus_answered_a :
  assert property (checker_bus_fire |-> ##2 job_reg_rsp_valid)
  else $error("regfile: register bus request not answered two cycles after it was taken");

  regfile_bus_response_timed_a :
  assert property (job_reg_rsp_valid |-> $past(checker_bus_fire, 2))
  else $error("regfile: register bus response not two cycles after its request");

  // reachability
  regfile_write_stall_c :
  cover property (reg_job_req_valid && !job_reg_req_ready);

  regfile_read_write_c :
  cover property (checker_ar_fire && checker_w_fire);

  // verilator lint_on SYNCASYNCNET

endmodule
`endif
