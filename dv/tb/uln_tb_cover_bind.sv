`default_nettype none

bind uln_top uln_tb_cover #(
    .READ_IDS (16'h000F),
    .WRITE_IDS(16'h00F0),
    .CODED_ID (5)
) u_tb_data_cover (
    .clk(clk),
    .rst_n(rst_n),
    .arid(m_axi_data_arid),
    .arvalid(m_axi_data_arvalid),
    .arready(m_axi_data_arready),
    .rid(m_axi_data_rid),
    .rresp(m_axi_data_rresp),
    .rlast(m_axi_data_rlast),
    .rvalid(m_axi_data_rvalid),
    .rready(m_axi_data_rready),
    .awid(m_axi_data_awid),
    .awvalid(m_axi_data_awvalid),
    .awready(m_axi_data_awready),
    .wstrb(m_axi_data_wstrb),
    .wlast(m_axi_data_wlast),
    .wvalid(m_axi_data_wvalid),
    .wready(m_axi_data_wready),
    .bid(m_axi_data_bid),
    .bresp(m_axi_data_bresp),
    .bvalid(m_axi_data_bvalid),
    .bready(m_axi_data_bready)
);

bind uln_top uln_tb_cover #(
    .READ_IDS (16'h0001),
    .WRITE_IDS(16'h0002),
    .CODED_ID (15),
    .RECORDS  (0),
    .ID_ORDER (0)
) u_tb_harq_cover (
    .clk(clk),
    .rst_n(rst_n),
    .arid(m_axi_harq_arid),
    .arvalid(m_axi_harq_arvalid),
    .arready(m_axi_harq_arready),
    .rid(m_axi_harq_rid),
    .rresp(m_axi_harq_rresp),
    .rlast(m_axi_harq_rlast),
    .rvalid(m_axi_harq_rvalid),
    .rready(m_axi_harq_rready),
    .awid(m_axi_harq_awid),
    .awvalid(m_axi_harq_awvalid),
    .awready(m_axi_harq_awready),
    .wstrb(m_axi_harq_wstrb),
    .wlast(m_axi_harq_wlast),
    .wvalid(m_axi_harq_wvalid),
    .wready(m_axi_harq_wready),
    .bid(m_axi_harq_bid),
    .bresp(m_axi_harq_bresp),
    .bvalid(m_axi_harq_bvalid),
    .bready(m_axi_harq_bready)
);

`default_nettype wire
