`ifndef SYNTHESIS
bind fme_fifo fme_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fme_fifo_checker (
    .clk(clk),
    .rst_n(rst_n),
    .fifo_in_valid_i(fifo_in_valid_i),
    .fifo_in_ready_o(fifo_in_ready_o),
    .fifo_in_data_i(fifo_in_data_i),
    .fifo_out_valid_o(fifo_out_valid_o),
    .fifo_out_ready_i(fifo_out_ready_i),
    .fifo_out_data_o(fifo_out_data_o),
    .fifo_count_o(fifo_count_o)
);

bind fme_skid fme_skid_checker #(
    .WIDTH(WIDTH)
) u_fme_skid_checker (
    .clk(clk),
    .rst_n(rst_n),
    .skid_in_valid_i(skid_in_valid_i),
    .skid_in_ready_o(skid_in_ready_o),
    .skid_in_data_i(skid_in_data_i),
    .skid_out_valid_o(skid_out_valid_o),
    .skid_out_ready_i(skid_out_ready_i),
    .skid_out_data_o(skid_out_data_o)
);

bind fme_ram_sp fme_ram_sp_checker #(
    .DEPTH     (DEPTH),
    .WIDTH     (WIDTH),
    .ADDR_W    (ADDR_W),
    .OUTPUT_REG(OUTPUT_REG)
) u_fme_ram_sp_checker (
    .clk(clk),
    .ram_en_i(ram_en_i),
    .ram_we_i(ram_we_i),
    .ram_addr_i(ram_addr_i),
    .ram_wdata_i(ram_wdata_i),
    .ram_rdata_o(ram_rdata_o)
);

bind fme_ram_1r1w fme_ram_1r1w_checker #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_fme_ram_1r1w_checker (
    .clk(clk),
    .ram_rd_en_i(ram_rd_en_i),
    .ram_rd_addr_i(ram_rd_addr_i),
    .ram_rd_data_o(ram_rd_data_o),
    .ram_wr_en_i(ram_wr_en_i),
    .ram_wr_addr_i(ram_wr_addr_i),
    .ram_wr_data_i(ram_wr_data_i)
);
`endif
