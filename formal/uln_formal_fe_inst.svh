  uln_dma_rd_if fetch_rd ();
  uln_dma_wr_if cpl_wr ();
  uln_job_if dispatch ();
  uln_job_done_if done ();
  uln_job_t slot_job[MAX_JOB_SLOTS];
  logic [MAX_JOB_SLOTS-1:0] kill;

  uln_job_fe #(
      .JOB_SLOTS(JOB_SLOTS)
  ) u_fe (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(),
      .s_axil_awaddr('0),
      .s_axil_awprot('0),
      .s_axil_wvalid(1'b0),
      .s_axil_wready(),
      .s_axil_wdata('0),
      .s_axil_wstrb('0),
      .s_axil_bvalid(),
      .s_axil_bready(1'b0),
      .s_axil_bresp(),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(),
      .s_axil_araddr('0),
      .s_axil_arprot('0),
      .s_axil_rvalid(),
      .s_axil_rready(1'b0),
      .s_axil_rdata(),
      .s_axil_rresp(),
      .fetch_rd(fetch_rd),
      .cpl_wr(cpl_wr),
      .dispatch(dispatch),
      .done(done),
      .slot_job(slot_job),
      .kill(kill),
      .slot_bus_error(slot_bus_error),
      .slot_busy(slot_busy),
      .axi_idle(1'b1),
      .offset_bg1(),
      .retry_offset_bg1(),
      .offset_bg2(),
      .retry_offset_bg2(),
      .harq_base(),
      .harq_stride(),
      .harq_format(),
      .irq()
  );
