module uln_dma_split
  import uln_pkg::*;
  import uln_dma_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,

    // request
    input logic req_valid,
    output logic req_ready,
    input logic [AXI_ADDR_W-1:0] req_addr,
    input logic [DMA_LEN_W-1:0] req_len,
    input logic [SLOT_W-1:0] req_slot,

    // next burst, taken when burst_take is high
    output logic burst_valid,
    input logic burst_take,
    output uln_dma_burst_t burst,

    output logic busy
);

  typedef struct packed {
    logic [PAGE_W-1:0] page;
    logic [PAGE_BEAT_W-1:0] page_beat;
    logic [REQ_BEATS_W-1:0] beats_m1;
    logic [SLOT_W-1:0] slot;
    logic [LANE_W-1:0] start_lane;
    logic [LANE_W-1:0] end_lane;
    logic [BEAT_COUNT_W-1:0] tail_bytes;
    logic spill;
  } request_t;

  localparam int unsigned SUM_W = DMA_LEN_W + 1;

  // request decode
  logic [SUM_W-1:0] end_offset;
  request_t incoming;
  logic queue_valid;
  logic queue_pop;
  request_t head;
  logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;

  // offset of the last byte from the start of the first beat
  assign end_offset = SUM_W'(req_len) + SUM_W'(req_addr[LANE_W-1:0]) - 1'b1;

  always_comb begin
    incoming.page = req_addr[AXI_ADDR_W-1-:PAGE_W];
    incoming.page_beat = req_addr[LANE_W+:PAGE_BEAT_W];
    incoming.beats_m1 = end_offset[SUM_W-1:LANE_W];
    incoming.slot = req_slot;
    incoming.start_lane = req_addr[LANE_W-1:0];
    incoming.end_lane = end_offset[LANE_W-1:0];
    incoming.tail_bytes = (req_len[LANE_W-1:0] == '0) ? BEAT_COUNT_W'(AXI_BYTES)
                                                      : BEAT_COUNT_W'(req_len[LANE_W-1:0]);
    incoming.spill = (end_offset[LANE_W-1:0] < req_addr[LANE_W-1:0]);
  end

  uln_fifo #(
      .WIDTH($bits(request_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(req_valid),
      .push_ready(req_ready),
      .push_data(incoming),
      .pop_valid(queue_valid),
      .pop_ready(queue_pop),
      .pop_data(head),
      .count(queue_count)
  );

  // request being cut
  logic active;
  logic first;
  logic [PAGE_W-1:0] page;
  logic [PAGE_BEAT_W-1:0] page_beat;
  logic [REQ_BEATS_W-1:0] left_m1;
  logic [SLOT_W-1:0] slot;
  logic [LANE_W-1:0] start_lane;
  logic [LANE_W-1:0] end_lane;
  logic [BEAT_COUNT_W-1:0] tail_bytes;
  logic spill;

  // burst ends at the page boundary or at the end of the request
  logic [BURST_LEN_W-1:0] room_m1;
  logic final_burst;
  logic [REQ_BEATS_W-1:0] left_after;
  logic advance;

  assign room_m1 = ~page_beat;
  assign final_burst = (left_m1 <= REQ_BEATS_W'(room_m1));
  assign left_after = left_m1 + ~REQ_BEATS_W'(room_m1);

  assign advance = active && (!burst_valid || burst_take);
  assign queue_pop = queue_valid && (!active || (advance && final_burst));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else if (queue_pop) begin
      active <= 1'b1;
    end else if (advance && final_burst) begin
      active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      slot <= head.slot;
      start_lane <= head.start_lane;
      end_lane <= head.end_lane;
      tail_bytes <= head.tail_bytes;
      spill <= head.spill;
      page <= head.page;
      page_beat <= head.page_beat;
      left_m1 <= head.beats_m1;
      first <= 1'b1;
    end else if (advance) begin
      page <= page + 1'b1;
      page_beat <= '0;
      left_m1 <= left_after;
      first <= 1'b0;
    end
  end

  // candidate burst
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_valid <= 1'b0;
    end else if (advance) begin
      burst_valid <= 1'b1;
    end else if (burst_take) begin
      burst_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      burst.beat_addr <= {page, page_beat};
      burst.len <= final_burst ? BURST_LEN_W'(left_m1) : room_m1;
      burst.slot <= slot;
      burst.req_first <= first;
      burst.req_last <= final_burst;
      burst.start_lane <= start_lane;
      burst.end_lane <= end_lane;
      burst.tail_bytes <= tail_bytes;
      burst.spill <= spill;
    end
  end

  assign busy = (queue_count != '0) || active || burst_valid;

endmodule
