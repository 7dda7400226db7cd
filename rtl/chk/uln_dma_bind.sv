`default_nettype none

bind uln_dma_master uln_dma_chk #(
    .NUM_RD(NUM_RD),
    .NUM_WR(NUM_WR),
    .RD_BUSY_MASK(RD_BUSY_MASK),
    .WR_BUSY_MASK(WR_BUSY_MASK)
) u_dma_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rd_req_valid(rd_req_valid),
    .rd_req_ready(rd_req_ready & {NUM_RD{rst_n}}),
    .rd_req_addr(rd_req_addr),
    .rd_req_len(rd_req_len),
    .rd_req_slot(rd_req_slot),
    .rd_rsp_valid(rd_rsp_valid & {NUM_RD{rst_n}}),
    .rd_rsp_ready(rd_rsp_ready),
    .rd_rsp_data(rd_rsp_data),
    .rd_rsp_count(rd_rsp_count),
    .rd_rsp_last(rd_rsp_last),
    .rd_rsp_error(rd_rsp_error),
    .wr_req_valid(wr_req_valid),
    .wr_req_ready(wr_req_ready & {NUM_WR{rst_n}}),
    .wr_req_addr(wr_req_addr),
    .wr_req_len(wr_req_len),
    .wr_req_slot(wr_req_slot),
    .wr_dat_valid(wr_dat_valid),
    .wr_dat_ready(wr_dat_ready & {NUM_WR{rst_n}}),
    .wr_dat_data(wr_dat_data),
    .wr_dat_count(wr_dat_count),
    .wr_dat_last(wr_dat_last),
    .wr_done_valid(wr_done_valid & {NUM_WR{rst_n}}),
    .wr_done_error(wr_done_error & wr_done_valid),
    .slot_error(slot_error),
    .slot_busy(slot_busy),
    .idle(idle),
    .rd_outstanding(u_rd.outstanding),
    .wr_outstanding(u_wr.outstanding)
);

bind uln_dma_master uln_axi_chk #(
    .ID_W  (uln_pkg::AXI_ID_W),
    .ADDR_W(uln_pkg::AXI_ADDR_W),
    .DATA_W(uln_pkg::AXI_DATA_W)
) u_axi_chk (
    .clk(clk),
    .rst_n(rst_n),
    .awid(m_axi_awid),
    .awaddr(m_axi_awaddr),
    .awlen(m_axi_awlen),
    .awsize(m_axi_awsize),
    .awburst(m_axi_awburst),
    .awcache(m_axi_awcache),
    .awprot(m_axi_awprot),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .wdata(m_axi_wdata),
    .wstrb(m_axi_wstrb),
    .wlast(m_axi_wlast),
    .wvalid(m_axi_wvalid),
    .wready(m_axi_wready),
    .bid(m_axi_bid),
    .bresp(m_axi_bresp),
    .bvalid(m_axi_bvalid),
    .bready(m_axi_bready),
    .arid(m_axi_arid),
    .araddr(m_axi_araddr),
    .arlen(m_axi_arlen),
    .arsize(m_axi_arsize),
    .arburst(m_axi_arburst),
    .arcache(m_axi_arcache),
    .arprot(m_axi_arprot),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .rid(m_axi_rid),
    .rdata(m_axi_rdata),
    .rresp(m_axi_rresp),
    .rlast(m_axi_rlast),
    .rvalid(m_axi_rvalid),
    .rready(m_axi_rready)
);

bind uln_dma_rd_client uln_dma_rd_chk #(
    .BUF_BEATS  (BUF_BEATS),
    .OUT_DEPTH  (OUT_DEPTH),
    .BUF_COUNT_W(BUF_COUNT_W),
    .OUT_COUNT_W(OUT_COUNT_W)
) u_rd_chk (
    .clk(clk),
    .rst_n(rst_n),
    .free(free),
    .stored(stored),
    .reserved(reserved),
    .out_count(out_count),
    .ar_request(ar_request),
    .ar_grant(ar_grant),
    .cand_take(cand_take),
    .queue_ready(queue_ready),
    .r_valid(r_valid),
    .r_last(r_last),
    .slot_valid(slot_valid),
    .out_push(out_push),
    .out_ready(out_ready),
    .head_pop(head_pop),
    .head_valid(head_valid),
    .read_real(read_real)
);

bind uln_dma_wr_client uln_dma_wr_chk #(
    .BUF_BEATS  (BUF_BEATS),
    .BUF_COUNT_W(BUF_COUNT_W)
) u_wr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .free(free),
    .buffered(buffered),
    .claim_request(claim_request),
    .claim_grant(claim_grant),
    .send_beat(send_beat),
    .send_drop(send_drop),
    .b_valid(b_valid),
    .slot_valid(slot_valid),
    .resp_ready(resp_ready),
    .retire(retire),
    .record_valid(record_valid),
    .dat_ready(dat_ready),
    .layout_valid(layout_valid)
);

bind uln_dma_client_arb uln_dma_arb_chk #(
    .NUM(NUM)
) u_arb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .request(request),
    .enable(enable),
    .grant(grant)
);

`default_nettype wire
