module uln_dma_master
  import uln_pkg::*;
#(
    parameter int unsigned NUM_RD = 4,
    parameter int unsigned NUM_WR = 4,
    parameter int unsigned RD_ID_BASE = 0,
    parameter int unsigned WR_ID_BASE = 4,
    // clients whose bursts belong to a job slot, counted as busy and dropped by a kill
    parameter logic [NUM_RD-1:0] RD_BUSY_MASK = '1,
    parameter logic [NUM_WR-1:0] WR_BUSY_MASK = '1,
    parameter logic [NUM_RD-1:0][31:0] RD_BUF_BEATS = {NUM_RD{32'd128}},
    parameter logic [NUM_WR-1:0][31:0] WR_BUF_BEATS = {NUM_WR{32'd128}}
) (
    input logic clk,
    input logic rst_n,

    uln_dma_rd_if.engine rd[NUM_RD],
    uln_dma_wr_if.engine wr[NUM_WR],

    // write address channel
    output logic [AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [7:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,
    output logic m_axi_awvalid,
    input logic m_axi_awready,

    // write data channel
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_BYTES-1:0] m_axi_wstrb,
    output logic m_axi_wlast,
    output logic m_axi_wvalid,
    input logic m_axi_wready,

    // write response channel
    input logic [AXI_ID_W-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    output logic m_axi_bready,

    // read address channel
    output logic [AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [7:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot,
    output logic m_axi_arvalid,
    input logic m_axi_arready,

    // read data channel
    input logic [AXI_ID_W-1:0] m_axi_rid,
    input logic [AXI_DATA_W-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    output logic m_axi_rready,

    input logic [MAX_JOB_SLOTS-1:0] kill,
    output logic [MAX_JOB_SLOTS-1:0] slot_error,
    output logic [MAX_JOB_SLOTS-1:0] slot_busy,
    output logic idle
);

  // client ports as flat arrays
  logic [NUM_RD-1:0] rd_req_valid;
  logic [NUM_RD-1:0] rd_req_ready;
  logic [NUM_RD-1:0][AXI_ADDR_W-1:0] rd_req_addr;
  logic [NUM_RD-1:0][DMA_LEN_W-1:0] rd_req_len;
  logic [NUM_RD-1:0][SLOT_W-1:0] rd_req_slot;
  logic [NUM_RD-1:0] rd_rsp_valid;
  logic [NUM_RD-1:0] rd_rsp_ready;
  logic [NUM_RD-1:0][AXI_DATA_W-1:0] rd_rsp_data;
  logic [NUM_RD-1:0][BEAT_COUNT_W-1:0] rd_rsp_count;
  logic [NUM_RD-1:0] rd_rsp_last;
  logic [NUM_RD-1:0] rd_rsp_error;

  logic [NUM_WR-1:0] wr_req_valid;
  logic [NUM_WR-1:0] wr_req_ready;
  logic [NUM_WR-1:0][AXI_ADDR_W-1:0] wr_req_addr;
  logic [NUM_WR-1:0][DMA_LEN_W-1:0] wr_req_len;
  logic [NUM_WR-1:0][SLOT_W-1:0] wr_req_slot;
  logic [NUM_WR-1:0] wr_dat_valid;
  logic [NUM_WR-1:0] wr_dat_ready;
  logic [NUM_WR-1:0][AXI_DATA_W-1:0] wr_dat_data;
  // verilator lint_off UNUSEDSIGNAL
  // the engine ends a request on dat_last, the checker compares dat_count with the length
  logic [NUM_WR-1:0][BEAT_COUNT_W-1:0] wr_dat_count;
  // verilator lint_on UNUSEDSIGNAL
  logic [NUM_WR-1:0] wr_dat_last;
  logic [NUM_WR-1:0] wr_done_valid;
  logic [NUM_WR-1:0] wr_done_error;

  // nothing is offered or accepted while rst_n is low, even in its first cycle
  for (genvar client = 0; client < NUM_RD; client++) begin : g_rd_port
    assign rd_req_valid[client] = rd[client].req_valid;
    assign rd_req_addr[client]  = rd[client].req_addr;
    assign rd_req_len[client]   = rd[client].req_len;
    assign rd_req_slot[client]  = rd[client].req_slot;
    assign rd_rsp_ready[client] = rd[client].rsp_ready;
    assign rd[client].req_ready = rd_req_ready[client] && rst_n;
    assign rd[client].rsp_valid = rd_rsp_valid[client] && rst_n;
    assign rd[client].rsp_data  = rd_rsp_data[client];
    assign rd[client].rsp_count = rd_rsp_count[client];
    assign rd[client].rsp_last  = rd_rsp_last[client];
    assign rd[client].rsp_error = rd_rsp_error[client];
  end

  for (genvar client = 0; client < NUM_WR; client++) begin : g_wr_port
    assign wr_req_valid[client] = wr[client].req_valid;
    assign wr_req_addr[client] = wr[client].req_addr;
    assign wr_req_len[client] = wr[client].req_len;
    assign wr_req_slot[client] = wr[client].req_slot;
    assign wr_dat_valid[client] = wr[client].dat_valid;
    assign wr_dat_data[client] = wr[client].dat_data;
    assign wr_dat_count[client] = wr[client].dat_count;
    assign wr_dat_last[client] = wr[client].dat_last;
    assign wr[client].req_ready = wr_req_ready[client] && rst_n;
    assign wr[client].dat_ready = wr_dat_ready[client] && rst_n;
    assign wr[client].done_valid = wr_done_valid[client] && rst_n;
    assign wr[client].done_error = wr_done_error[client];
  end

  // kill is registered here, so a burst granted in the cycle kill rises is still issued
  logic [MAX_JOB_SLOTS-1:0] kill_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kill_q <= '0;
    end else begin
      kill_q <= kill;
    end
  end

  // engines
  logic [MAX_JOB_SLOTS-1:0] rd_slot_error;
  logic [MAX_JOB_SLOTS-1:0] rd_slot_busy;
  logic rd_idle;
  logic rd_arvalid;
  logic rd_rready;
  logic [MAX_JOB_SLOTS-1:0] wr_slot_error;
  logic [MAX_JOB_SLOTS-1:0] wr_slot_busy;
  logic wr_idle;
  logic wr_awvalid;
  logic wr_wvalid;
  logic wr_bready;

  uln_dma_rd #(
      .NUM(NUM_RD),
      .ID_BASE(RD_ID_BASE),
      .BUSY_MASK(RD_BUSY_MASK),
      .KILL_MASK(RD_BUSY_MASK),
      .BUF_BEATS(RD_BUF_BEATS)
  ) u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(rd_req_valid),
      .req_ready(rd_req_ready),
      .req_addr(rd_req_addr),
      .req_len(rd_req_len),
      .req_slot(rd_req_slot),
      .rsp_valid(rd_rsp_valid),
      .rsp_ready(rd_rsp_ready),
      .rsp_data(rd_rsp_data),
      .rsp_count(rd_rsp_count),
      .rsp_last(rd_rsp_last),
      .rsp_error(rd_rsp_error),
      .kill(kill_q),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(rd_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(rd_rready),
      .slot_error(rd_slot_error),
      .slot_busy(rd_slot_busy),
      .idle(rd_idle)
  );

  uln_dma_wr #(
      .NUM(NUM_WR),
      .ID_BASE(WR_ID_BASE),
      .BUSY_MASK(WR_BUSY_MASK),
      .KILL_MASK(WR_BUSY_MASK),
      .BUF_BEATS(WR_BUF_BEATS)
  ) u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(wr_req_valid),
      .req_ready(wr_req_ready),
      .req_addr(wr_req_addr),
      .req_len(wr_req_len),
      .req_slot(wr_req_slot),
      .dat_valid(wr_dat_valid),
      .dat_ready(wr_dat_ready),
      .dat_data(wr_dat_data),
      .dat_last(wr_dat_last),
      .done_valid(wr_done_valid),
      .done_error(wr_done_error),
      .kill(kill_q),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(wr_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(wr_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(wr_bready),
      .slot_error(wr_slot_error),
      .slot_busy(wr_slot_busy),
      .idle(wr_idle)
  );

  assign m_axi_arvalid = rd_arvalid && rst_n;
  assign m_axi_rready = rd_rready && rst_n;
  assign m_axi_awvalid = wr_awvalid && rst_n;
  assign m_axi_wvalid = wr_wvalid && rst_n;
  assign m_axi_bready = wr_bready && rst_n;

  // a read and a write error of one slot in the same cycle give one pulse
  assign slot_error = (rd_slot_error | wr_slot_error) & {MAX_JOB_SLOTS{rst_n}};
  assign slot_busy = rd_slot_busy | wr_slot_busy;
  assign idle = rd_idle && wr_idle;

endmodule
