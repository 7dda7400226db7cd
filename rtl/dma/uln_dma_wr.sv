module uln_dma_wr
  import uln_pkg::*;
  import uln_dma_pkg::*;
#(
    parameter int unsigned NUM = 4,
    parameter int unsigned ID_BASE = 4,
    parameter logic [NUM-1:0] BUSY_MASK = '1,
    parameter logic [NUM-1:0] KILL_MASK = '1,
    parameter logic [NUM-1:0][31:0] BUF_BEATS = {NUM{32'd128}},
    parameter int unsigned W_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // clients
    input logic [NUM-1:0] req_valid,
    output logic [NUM-1:0] req_ready,
    input logic [NUM-1:0][AXI_ADDR_W-1:0] req_addr,
    input logic [NUM-1:0][DMA_LEN_W-1:0] req_len,
    input logic [NUM-1:0][SLOT_W-1:0] req_slot,
    input logic [NUM-1:0] dat_valid,
    output logic [NUM-1:0] dat_ready,
    input logic [NUM-1:0][AXI_DATA_W-1:0] dat_data,
    input logic [NUM-1:0] dat_last,
    output logic [NUM-1:0] done_valid,
    output logic [NUM-1:0] done_error,

    input logic [MAX_JOB_SLOTS-1:0] kill,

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
    // verilator lint_off UNUSEDSIGNAL
    // bit 0 only tells OKAY from EXOKAY and SLVERR from DECERR
    input logic [1:0] m_axi_bresp,
    // verilator lint_on UNUSEDSIGNAL
    input logic m_axi_bvalid,
    output logic m_axi_bready,

    output logic [MAX_JOB_SLOTS-1:0] slot_error,
    output logic [MAX_JOB_SLOTS-1:0] slot_busy,
    output logic idle
);

  localparam int unsigned CLIENT_W = (NUM > 1) ? $clog2(NUM) : 1;
  localparam int unsigned W_COUNT_W = $clog2(W_DEPTH + 1);
  localparam int unsigned ORDER_COUNT_W = $clog2(MAX_OUTSTANDING + 1);

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [BEAT_ADDR_W-1:0] beat_addr;
    logic [BURST_LEN_W-1:0] len;
  } aw_t;

  // burst in bus order, for the data channel
  typedef struct packed {
    logic [CLIENT_W-1:0] client;
    logic drop;
    logic [BURST_LEN_W-1:0] len;
    logic req_first;
    logic req_last;
    logic [LANE_W-1:0] start_lane;
    logic [LANE_W-1:0] end_lane;
  } order_t;

  typedef struct packed {
    logic last;
    logic [AXI_BYTES-1:0] strb;
    logic [AXI_DATA_W-1:0] data;
  } w_t;

  // verilator lint_off UNUSEDSIGNAL
  // levels and flags that only the bound checker reads
  logic [ORDER_COUNT_W-1:0] order_count;
  logic w_ready;
  logic [W_COUNT_W-1:0] w_count;
  // verilator lint_on UNUSEDSIGNAL

  // registered write responses, always accepted
  logic b_valid;
  logic [AXI_ID_W-1:0] b_id;
  logic b_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_bready <= 1'b0;
      b_valid <= 1'b0;
    end else begin
      m_axi_bready <= 1'b1;
      b_valid <= m_axi_bvalid && m_axi_bready;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_bvalid && m_axi_bready) begin
      b_id <= m_axi_bid;
      b_error <= m_axi_bresp[1];
    end
  end

  // clients
  logic [NUM-1:0] claim_request;
  logic [NUM-1:0] claim_drop;
  logic [NUM-1:0] claim_grant;
  uln_dma_burst_t claim_burst[NUM];
  logic [NUM-1:0] send_beat;
  logic [NUM-1:0] send_drop;
  logic [BURST_LEN_W-1:0] send_len;
  logic [AXI_DATA_W-1:0] send_data[NUM];
  logic [NUM-1:0][MAX_JOB_SLOTS-1:0] error_slots;
  logic [NUM-1:0][MAX_JOB_SLOTS-1:0] busy_slots;
  logic [NUM-1:0] client_busy;

  for (genvar client = 0; client < NUM; client++) begin : g_client
    uln_dma_wr_client #(
        .BUF_BEATS (int'(BUF_BEATS[client])),
        .COUNT_BUSY(BUSY_MASK[client])
    ) u_client (
        .clk(clk),
        .rst_n(rst_n),
        .req_valid(req_valid[client]),
        .req_ready(req_ready[client]),
        .req_addr(req_addr[client]),
        .req_len(req_len[client]),
        .req_slot(req_slot[client]),
        .dat_valid(dat_valid[client]),
        .dat_ready(dat_ready[client]),
        .dat_data(dat_data[client]),
        .dat_last(dat_last[client]),
        .done_valid(done_valid[client]),
        .done_error(done_error[client]),
        .kill(KILL_MASK[client] ? kill : '0),
        .claim_request(claim_request[client]),
        .claim_drop(claim_drop[client]),
        .claim_grant(claim_grant[client]),
        .claim_burst(claim_burst[client]),
        .send_beat(send_beat[client]),
        .send_drop(send_drop[client]),
        .send_len(send_len),
        .send_data(send_data[client]),
        .b_valid(b_valid && (b_id == AXI_ID_W'(ID_BASE + client))),
        .b_error(b_error),
        .error_slots(error_slots[client]),
        .busy_slots(busy_slots[client]),
        .busy(client_busy[client])
    );
  end

  // claim arbitration, a dropped burst skips the address channel
  logic [OUTSTANDING_W-1:0] outstanding;
  logic aw_in_ready;
  logic aw_open;
  logic order_ready;
  logic [NUM-1:0] eligible;
  logic aw_push;
  aw_t aw_next;
  aw_t aw_out;
  order_t order_next;

  assign aw_open  = aw_in_ready && (outstanding != OUTSTANDING_W'(MAX_OUTSTANDING));
  assign eligible = claim_request & (claim_drop | {NUM{aw_open}});

  uln_dma_client_arb #(
      .NUM(NUM)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(eligible),
      .enable(order_ready),
      .grant(claim_grant)
  );

  always_comb begin
    aw_push = 1'b0;
    aw_next = '0;
    order_next = '0;
    for (int client = 0; client < NUM; client++) begin
      if (claim_grant[client]) begin
        aw_push = !claim_drop[client];
        aw_next.id = AXI_ID_W'(ID_BASE + client);
        aw_next.beat_addr = claim_burst[client].beat_addr;
        aw_next.len = claim_burst[client].len;
        order_next.client = CLIENT_W'(client);
        order_next.drop = claim_drop[client];
        order_next.len = claim_burst[client].len;
        order_next.req_first = claim_burst[client].req_first;
        order_next.req_last = claim_burst[client].req_last;
        order_next.start_lane = claim_burst[client].start_lane;
        order_next.end_lane = claim_burst[client].end_lane;
      end
    end
  end

  uln_skid #(
      .WIDTH($bits(aw_t))
  ) u_aw (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(aw_push),
      .in_ready(aw_in_ready),
      .in_data(aw_next),
      .out_valid(m_axi_awvalid),
      .out_ready(m_axi_awready),
      .out_data(aw_out)
  );

  assign m_axi_awid = aw_out.id;
  assign m_axi_awaddr = {aw_out.beat_addr, LANE_W'(0)};
  assign m_axi_awlen = 8'(aw_out.len);
  assign m_axi_awsize = AXI_SIZE;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awcache = AXI_CACHE;
  assign m_axi_awprot = AXI_PROT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OUTSTANDING_W'(aw_push) - OUTSTANDING_W'(b_valid);
    end
  end

  // write data follows the address order
  logic   order_valid;
  logic   order_pop;
  order_t order;

  uln_fifo #(
      .WIDTH($bits(order_t)),
      .DEPTH(MAX_OUTSTANDING)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(claim_grant != '0),
      .push_ready(order_ready),
      .push_data(order_next),
      .pop_valid(order_valid),
      .pop_ready(order_pop),
      .pop_data(order),
      .count(order_count)
  );

  logic [BURST_LEN_W-1:0] send_index;
  logic [W_COUNT_W-1:0] w_reserved;
  logic send_now;
  logic drop_now;
  logic w_push;
  logic w_pop;

  assign drop_now  = order_valid && order.drop;
  assign send_now  = order_valid && !order.drop && (w_reserved < W_COUNT_W'(W_DEPTH));
  assign order_pop = drop_now || (send_now && (send_index == order.len));
  assign send_len  = order.len;

  always_comb begin
    for (int client = 0; client < NUM; client++) begin
      send_beat[client] = send_now && (order.client == CLIENT_W'(client));
      send_drop[client] = drop_now && (order.client == CLIENT_W'(client));
    end
  end

  // one cycle for the buffer read
  logic stage_valid;
  logic [CLIENT_W-1:0] stage_client;
  logic stage_first;
  logic stage_final;
  logic stage_last;
  logic [LANE_W-1:0] stage_start;
  logic [LANE_W-1:0] stage_end;
  w_t w_next;
  w_t w_head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      send_index  <= '0;
      stage_valid <= 1'b0;
      w_reserved  <= '0;
    end else begin
      if (send_now) begin
        send_index <= (send_index == order.len) ? '0 : send_index + 1'b1;
      end
      stage_valid <= send_now;
      w_reserved  <= w_reserved + W_COUNT_W'(send_now) - W_COUNT_W'(w_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (send_now) begin
      stage_client <= order.client;
      stage_first <= order.req_first && (send_index == '0);
      stage_final <= order.req_last && (send_index == order.len);
      stage_last <= (send_index == order.len);
      stage_start <= order.start_lane;
      stage_end <= order.end_lane;
    end
  end

  always_comb begin
    w_next.data = send_data[stage_client];
    w_next.last = stage_last;
    for (int lane = 0; lane < AXI_BYTES; lane++) begin
      w_next.strb[lane] = (!stage_first || (lane >= int'(stage_start))) &&
          (!stage_final || (lane <= int'(stage_end)));
    end
  end

  assign w_push = stage_valid;
  assign w_pop  = m_axi_wvalid && m_axi_wready;

  uln_fifo #(
      .WIDTH($bits(w_t)),
      .DEPTH(W_DEPTH)
  ) u_w (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(w_push),
      .push_ready(w_ready),
      .push_data(w_next),
      .pop_valid(m_axi_wvalid),
      .pop_ready(m_axi_wready),
      .pop_data(w_head),
      .count(w_count)
  );

  assign m_axi_wdata = w_head.data;
  assign m_axi_wstrb = w_head.strb;
  assign m_axi_wlast = w_head.last;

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

  assign idle = (client_busy == '0) && (outstanding == '0) && !order_valid &&
      (w_reserved == '0) && (slot_error == '0);

endmodule
