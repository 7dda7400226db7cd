module uln_dma_rd
  import uln_pkg::*;
  import uln_dma_pkg::*;
#(
    parameter int unsigned NUM = 4,
    parameter int unsigned ID_BASE = 0,
    parameter logic [NUM-1:0] BUSY_MASK = '1,
    parameter logic [NUM-1:0] KILL_MASK = '1,
    parameter logic [NUM-1:0][31:0] BUF_BEATS = {NUM{32'd128}},
    parameter int unsigned OUT_DEPTH = 5
) (
    input logic clk,
    input logic rst_n,

    // clients
    input logic [NUM-1:0] req_valid,
    output logic [NUM-1:0] req_ready,
    input logic [NUM-1:0][AXI_ADDR_W-1:0] req_addr,
    input logic [NUM-1:0][DMA_LEN_W-1:0] req_len,
    input logic [NUM-1:0][SLOT_W-1:0] req_slot,
    output logic [NUM-1:0] rsp_valid,
    input logic [NUM-1:0] rsp_ready,
    output logic [NUM-1:0][AXI_DATA_W-1:0] rsp_data,
    output logic [NUM-1:0][BEAT_COUNT_W-1:0] rsp_count,
    output logic [NUM-1:0] rsp_last,
    output logic [NUM-1:0] rsp_error,

    input logic [MAX_JOB_SLOTS-1:0] kill,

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
    // verilator lint_off UNUSEDSIGNAL
    // bit 0 only tells OKAY from EXOKAY and SLVERR from DECERR
    input logic [1:0] m_axi_rresp,
    // verilator lint_on UNUSEDSIGNAL
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    output logic m_axi_rready,

    output logic [MAX_JOB_SLOTS-1:0] slot_error,
    output logic [MAX_JOB_SLOTS-1:0] slot_busy,
    output logic idle
);

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [BEAT_ADDR_W-1:0] beat_addr;
    logic [BURST_LEN_W-1:0] len;
  } ar_t;

  // registered read data, always accepted
  logic r_valid;
  logic [AXI_ID_W-1:0] r_id;
  logic [AXI_DATA_W-1:0] r_data;
  logic r_error;
  logic r_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_rready <= 1'b0;
      r_valid <= 1'b0;
    end else begin
      m_axi_rready <= 1'b1;
      r_valid <= m_axi_rvalid && m_axi_rready;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_rvalid && m_axi_rready) begin
      r_id <= m_axi_rid;
      r_data <= m_axi_rdata;
      r_error <= m_axi_rresp[1];
      r_last <= m_axi_rlast;
    end
  end

  // clients
  logic [NUM-1:0] ar_request;
  logic [NUM-1:0] ar_grant;
  uln_dma_burst_t ar_burst[NUM];
  logic [NUM-1:0][MAX_JOB_SLOTS-1:0] error_slots;
  logic [NUM-1:0][MAX_JOB_SLOTS-1:0] busy_slots;
  logic [NUM-1:0] client_busy;

  for (genvar client = 0; client < NUM; client++) begin : g_client
    uln_dma_rd_client #(
        .BUF_BEATS (int'(BUF_BEATS[client])),
        .OUT_DEPTH (OUT_DEPTH),
        .COUNT_BUSY(BUSY_MASK[client])
    ) u_client (
        .clk(clk),
        .rst_n(rst_n),
        .req_valid(req_valid[client]),
        .req_ready(req_ready[client]),
        .req_addr(req_addr[client]),
        .req_len(req_len[client]),
        .req_slot(req_slot[client]),
        .rsp_valid(rsp_valid[client]),
        .rsp_ready(rsp_ready[client]),
        .rsp_data(rsp_data[client]),
        .rsp_count(rsp_count[client]),
        .rsp_last(rsp_last[client]),
        .rsp_error(rsp_error[client]),
        .kill(KILL_MASK[client] ? kill : '0),
        .ar_request(ar_request[client]),
        .ar_grant(ar_grant[client]),
        .ar_burst(ar_burst[client]),
        .r_valid(r_valid && (r_id == AXI_ID_W'(ID_BASE + client))),
        .r_data(r_data),
        .r_error(r_error),
        .r_last(r_last),
        .error_slots(error_slots[client]),
        .busy_slots(busy_slots[client]),
        .busy(client_busy[client])
    );
  end

  // address arbitration
  logic [OUTSTANDING_W-1:0] outstanding;
  logic ar_in_ready;
  logic ar_push;
  ar_t ar_next;
  ar_t ar_out;

  uln_dma_client_arb #(
      .NUM(NUM)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(ar_request),
      .enable(ar_in_ready && (outstanding != OUTSTANDING_W'(MAX_OUTSTANDING))),
      .grant(ar_grant)
  );

  assign ar_push = (ar_grant != '0);

  always_comb begin
    ar_next = '0;
    for (int client = 0; client < NUM; client++) begin
      if (ar_grant[client]) begin
        ar_next.id = AXI_ID_W'(ID_BASE + client);
        ar_next.beat_addr = ar_burst[client].beat_addr;
        ar_next.len = ar_burst[client].len;
      end
    end
  end

  uln_skid #(
      .WIDTH($bits(ar_t))
  ) u_ar (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ar_push),
      .in_ready(ar_in_ready),
      .in_data(ar_next),
      .out_valid(m_axi_arvalid),
      .out_ready(m_axi_arready),
      .out_data(ar_out)
  );

  assign m_axi_arid = ar_out.id;
  assign m_axi_araddr = {ar_out.beat_addr, LANE_W'(0)};
  assign m_axi_arlen = 8'(ar_out.len);
  assign m_axi_arsize = AXI_SIZE;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arcache = AXI_CACHE;
  assign m_axi_arprot = AXI_PROT;

  // bursts from grant to last beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OUTSTANDING_W'(ar_push) - OUTSTANDING_W'(r_valid && r_last);
    end
  end

  // per-slot reports
  logic [MAX_JOB_SLOTS-1:0] error_any;

  always_comb begin
    error_any = '0;
    slot_busy = '0;
    for (int client = 0; client < NUM; client++) begin
      error_any |= error_slots[client];
      slot_busy |= busy_slots[client];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_error <= '0;
    end else begin
      slot_error <= error_any;
    end
  end

  assign idle = (client_busy == '0) && (outstanding == '0) && (slot_error == '0);

endmodule
