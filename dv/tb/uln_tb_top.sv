`default_nettype none

module uln_tb_top
  import uln_pkg::*;
  import uln_tb_pkg::*;
#(
    parameter int unsigned LANES = 32,
    parameter int unsigned JOB_SLOTS = 8,
    parameter bit ENCODER_EN = 1'b0,
    parameter bit HARQ_EN = 1'b0,
    parameter bit RETRY_EN = 1'b1
);

  logic clk = 1'b0;
  always #1 clk = ~clk;

  uln_tb_axil_if axil (.clk(clk));
  uln_tb_axi_if data_bus ();
  uln_tb_axi_if harq_bus ();

  uln_top #(
      .LANES(LANES),
      .JOB_SLOTS(JOB_SLOTS),
      .ENCODER_EN(ENCODER_EN),
      .HARQ_EN(HARQ_EN),
      .RETRY_EN(RETRY_EN)
  ) u_dut (
      .clk(clk),
      .rst_n(axil.rst_n),
      .s_axil_awvalid(axil.awvalid),
      .s_axil_awready(axil.awready),
      .s_axil_awaddr(axil.awaddr),
      .s_axil_awprot(axil.awprot),
      .s_axil_wvalid(axil.wvalid),
      .s_axil_wready(axil.wready),
      .s_axil_wdata(axil.wdata),
      .s_axil_wstrb(axil.wstrb),
      .s_axil_bvalid(axil.bvalid),
      .s_axil_bready(axil.bready),
      .s_axil_bresp(axil.bresp),
      .s_axil_arvalid(axil.arvalid),
      .s_axil_arready(axil.arready),
      .s_axil_araddr(axil.araddr),
      .s_axil_arprot(axil.arprot),
      .s_axil_rvalid(axil.rvalid),
      .s_axil_rready(axil.rready),
      .s_axil_rdata(axil.rdata),
      .s_axil_rresp(axil.rresp),
      .m_axi_data_awid(data_bus.awid),
      .m_axi_data_awaddr(data_bus.awaddr),
      .m_axi_data_awlen(data_bus.awlen),
      .m_axi_data_awsize(data_bus.awsize),
      .m_axi_data_awburst(data_bus.awburst),
      .m_axi_data_awcache(data_bus.awcache),
      .m_axi_data_awprot(data_bus.awprot),
      .m_axi_data_awvalid(data_bus.awvalid),
      .m_axi_data_awready(data_bus.awready),
      .m_axi_data_wdata(data_bus.wdata),
      .m_axi_data_wstrb(data_bus.wstrb),
      .m_axi_data_wlast(data_bus.wlast),
      .m_axi_data_wvalid(data_bus.wvalid),
      .m_axi_data_wready(data_bus.wready),
      .m_axi_data_bid(data_bus.bid),
      .m_axi_data_bresp(data_bus.bresp),
      .m_axi_data_bvalid(data_bus.bvalid),
      .m_axi_data_bready(data_bus.bready),
      .m_axi_data_arid(data_bus.arid),
      .m_axi_data_araddr(data_bus.araddr),
      .m_axi_data_arlen(data_bus.arlen),
      .m_axi_data_arsize(data_bus.arsize),
      .m_axi_data_arburst(data_bus.arburst),
      .m_axi_data_arcache(data_bus.arcache),
      .m_axi_data_arprot(data_bus.arprot),
      .m_axi_data_arvalid(data_bus.arvalid),
      .m_axi_data_arready(data_bus.arready),
      .m_axi_data_rid(data_bus.rid),
      .m_axi_data_rdata(data_bus.rdata),
      .m_axi_data_rresp(data_bus.rresp),
      .m_axi_data_rlast(data_bus.rlast),
      .m_axi_data_rvalid(data_bus.rvalid),
      .m_axi_data_rready(data_bus.rready),
      .m_axi_harq_awid(harq_bus.awid),
      .m_axi_harq_awaddr(harq_bus.awaddr),
      .m_axi_harq_awlen(harq_bus.awlen),
      .m_axi_harq_awsize(harq_bus.awsize),
      .m_axi_harq_awburst(harq_bus.awburst),
      .m_axi_harq_awcache(harq_bus.awcache),
      .m_axi_harq_awprot(harq_bus.awprot),
      .m_axi_harq_awvalid(harq_bus.awvalid),
      .m_axi_harq_awready(harq_bus.awready),
      .m_axi_harq_wdata(harq_bus.wdata),
      .m_axi_harq_wstrb(harq_bus.wstrb),
      .m_axi_harq_wlast(harq_bus.wlast),
      .m_axi_harq_wvalid(harq_bus.wvalid),
      .m_axi_harq_wready(harq_bus.wready),
      .m_axi_harq_bid(harq_bus.bid),
      .m_axi_harq_bresp(harq_bus.bresp),
      .m_axi_harq_bvalid(harq_bus.bvalid),
      .m_axi_harq_bready(harq_bus.bready),
      .m_axi_harq_arid(harq_bus.arid),
      .m_axi_harq_araddr(harq_bus.araddr),
      .m_axi_harq_arlen(harq_bus.arlen),
      .m_axi_harq_arsize(harq_bus.arsize),
      .m_axi_harq_arburst(harq_bus.arburst),
      .m_axi_harq_arcache(harq_bus.arcache),
      .m_axi_harq_arprot(harq_bus.arprot),
      .m_axi_harq_arvalid(harq_bus.arvalid),
      .m_axi_harq_arready(harq_bus.arready),
      .m_axi_harq_rid(harq_bus.rid),
      .m_axi_harq_rdata(harq_bus.rdata),
      .m_axi_harq_rresp(harq_bus.rresp),
      .m_axi_harq_rlast(harq_bus.rlast),
      .m_axi_harq_rvalid(harq_bus.rvalid),
      .m_axi_harq_rready(harq_bus.rready),
      .irq(axil.irq)
  );

  uln_tb_design_probe u_probe ();

  uln_tb_axi_mem #(
      .NAME("data")
  ) u_data_mem (
      .clk  (clk),
      .rst_n(axil.rst_n),
      .bus  (data_bus)
  );

  uln_tb_axi_mem #(
      .NAME("harq")
  ) u_harq_mem (
      .clk  (clk),
      .rst_n(axil.rst_n),
      .bus  (harq_bus)
  );

  // watchdog
  longint unsigned cycles = 0;
  longint unsigned cycle_limit = 3_000_000;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == cycle_limit) begin
      $display("FAIL: watchdog expired after %0d cycles", cycles);
      uln_tb_exit(1);
    end
  end

  initial begin
    uln_tb_axil driver;
    uln_tb_env env;
    uln_tb_tests tests;
    string test;

    axil.rst_n = 1'b0;
    driver = new(axil);
    driver.idle_bus();
    if (!$value$plusargs("test=%s", test)) begin
      $display("FAIL: no +test=<name>");
      uln_tb_exit(2);
    end
    void'($value$plusargs("cycles=%d", cycle_limit));

    env   = new(driver, LANES, JOB_SLOTS, ENCODER_EN, HARQ_EN, RETRY_EN);
    tests = new(env, u_probe.probe);
    tests.run(test);
    env.finish();
  end

endmodule

`default_nettype wire
