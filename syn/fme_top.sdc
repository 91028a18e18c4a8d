create_clock -name clk -period 3125 [get_ports clk]
set_clock_uncertainty -setup 60 [get_clocks clk]

# port groups
set register_inputs [get_ports {s_axil_awvalid s_axil_awaddr* s_axil_awprot* s_axil_wvalid s_axil_wdata* \
                                s_axil_wstrb* s_axil_bready s_axil_arvalid s_axil_araddr* s_axil_arprot* \
                                s_axil_rready}]
set register_outputs [get_ports {s_axil_awready s_axil_wready s_axil_bvalid s_axil_bresp* s_axil_arready \
                                 s_axil_rvalid s_axil_rdata* s_axil_rresp*}]
set memory_inputs [get_ports {m_axi_awready m_axi_wready m_axi_bvalid m_axi_bid* m_axi_bresp* \
                              m_axi_arready m_axi_rvalid m_axi_rid* m_axi_rdata* m_axi_rresp* m_axi_rlast}]
set memory_outputs [get_ports {m_axi_awvalid m_axi_awid* m_axi_awaddr* m_axi_awlen* m_axi_awsize* \
                               m_axi_awburst* m_axi_wvalid m_axi_wdata* m_axi_wstrb* m_axi_wlast \
                               m_axi_bready m_axi_arvalid m_axi_arid* m_axi_araddr* m_axi_arlen* \
                               m_axi_arsize* m_axi_arburst* m_axi_rready}]
set notify_inputs [get_ports notify_ready]
set notify_outputs [get_ports {notify_valid notify_ctx* notify_poc* notify_ctu* irq}]

# register port
# The register port meets a register slice of the peripheral interconnect at the
# block edge, a third of the period each way. Its ready outputs follow the valid
# inputs without a register, so the two budgets must leave that path a third too.
set_input_delay -clock clk -max 1040 $register_inputs
set_input_delay -clock clk -min 50 $register_inputs
set_output_delay -clock clk -max 1040 $register_outputs
set_output_delay -clock clk -min 30 $register_outputs

# memory port
# The manager port meets the system interconnect's register slice at the block
# edge, which needs a third of the period for its wire and setup.
set_input_delay -clock clk -max 1040 $memory_inputs
set_input_delay -clock clk -min 50 $memory_inputs
set_output_delay -clock clk -max 1040 $memory_outputs
set_output_delay -clock clk -min 30 $memory_outputs

# record notify stream and interrupt
set_input_delay -clock clk -max 1040 $notify_inputs
set_input_delay -clock clk -min 50 $notify_inputs
set_output_delay -clock clk -max 1040 $notify_outputs
set_output_delay -clock clk -min 30 $notify_outputs

# reset
# The rst_n pin reaches only the two flops of the reset synchronizer, whose release is
# asynchronous to clk by design, so it is cut here. The synchronizer's output net to
# the units is not cut, so its recovery is timed here at the slow corner. The block has
# no layout of its own, so that net's removal and routed delay are not timed.
set_false_path -from [get_ports rst_n]
