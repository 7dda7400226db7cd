module uln_dma_wr_client
  import uln_pkg::*;
  import uln_dma_pkg::*;
#(
    parameter int unsigned BUF_BEATS = 128,
    parameter int unsigned QUEUE_BURSTS = MAX_OUTSTANDING,
    parameter int unsigned DATA_QUEUE = 4,
    parameter bit COUNT_BUSY = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // client request
    input logic req_valid,
    output logic req_ready,
    input logic [AXI_ADDR_W-1:0] req_addr,
    input logic [DMA_LEN_W-1:0] req_len,
    input logic [SLOT_W-1:0] req_slot,

    // client data
    input logic dat_valid,
    output logic dat_ready,
    input logic [AXI_DATA_W-1:0] dat_data,
    input logic dat_last,

    // completion
    output logic done_valid,
    output logic done_error,

    input logic [MAX_JOB_SLOTS-1:0] kill,

    // burst claim, sent as AW or dropped
    output logic claim_request,
    output logic claim_drop,
    input logic claim_grant,
    output uln_dma_burst_t claim_burst,

    // buffer read for the write data channel
    input logic send_beat,
    input logic send_drop,
    input logic [BURST_LEN_W-1:0] send_len,
    output logic [AXI_DATA_W-1:0] send_data,

    // write response of this client
    input logic b_valid,
    input logic b_error,

    output logic [MAX_JOB_SLOTS-1:0] error_slots,
    output logic [MAX_JOB_SLOTS-1:0] busy_slots,
    output logic busy
);

  localparam int unsigned BUF_ADDR_W = $clog2(BUF_BEATS);
  localparam int unsigned BUF_COUNT_W = $clog2(BUF_BEATS + 1);
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_BURSTS + 1);
  localparam int unsigned DATA_COUNT_W = $clog2(DATA_QUEUE + 1);
  localparam int unsigned OPEN_W = $clog2(QUEUE_BURSTS + 16);
  localparam int unsigned JUMP_W = BUF_ADDR_W + 2;
  localparam logic [JUMP_W-1:0] WRAP_STEP = JUMP_W'(1) - JUMP_W'(BUF_BEATS);

  typedef struct packed {
    logic [LANE_W-1:0] start_lane;
    logic spill;
  } layout_t;

  typedef struct packed {
    logic skipped;
    logic req_last;
    logic [SLOT_W-1:0] slot;
  } record_t;

  typedef struct packed {
    logic flush;
    logic [AXI_BYTES-1:0] prev_lanes;
  } side_t;

  // verilator lint_off UNUSEDSIGNAL
  // levels and flags that only the bound checker reads
  logic [DATA_COUNT_W-1:0] layout_count;
  logic [QUEUE_COUNT_W-1:0] record_count;
  logic slot_valid;
  logic [QUEUE_COUNT_W-1:0] slot_count;
  logic resp_ready;
  logic [QUEUE_COUNT_W-1:0] resp_count;
  // verilator lint_on UNUSEDSIGNAL

  if (BUF_BEATS < MAX_BURST_BEATS) begin : g_too_small
    $error("BUF_BEATS must hold one full burst");
  end

  // request into the splitter and the data path together
  logic split_ready;
  logic layout_ready;
  logic cand_valid;
  logic cand_take;
  uln_dma_burst_t cand;
  logic split_busy;
  layout_t incoming_layout;

  assign req_ready = split_ready && layout_ready;

  uln_dma_split u_split (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(req_valid && layout_ready),
      .req_ready(split_ready),
      .req_addr(req_addr),
      .req_len(req_len),
      .req_slot(req_slot),
      .burst_valid(cand_valid),
      .burst_take(cand_take),
      .burst(cand),
      .busy(split_busy)
  );

  // the last client beat spills into one more bus beat when it crosses the lane boundary
  logic [LANE_W:0] tail_end;

  assign tail_end = {1'b0, req_addr[LANE_W-1:0]} + {1'b0, req_len[LANE_W-1:0]} - 1'b1;
  assign incoming_layout.start_lane = req_addr[LANE_W-1:0];
  assign incoming_layout.spill = (req_len[LANE_W-1:0] == '0) ? (req_addr[LANE_W-1:0] != '0)
                                                            : tail_end[LANE_W];

  logic layout_valid;
  logic layout_pop;
  layout_t layout;

  uln_fifo #(
      .WIDTH($bits(layout_t)),
      .DEPTH(DATA_QUEUE)
  ) u_layout (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(req_valid && split_ready),
      .push_ready(layout_ready),
      .push_data(incoming_layout),
      .pop_valid(layout_valid),
      .pop_ready(layout_pop),
      .pop_data(layout),
      .count(layout_count)
  );

  // client beats, plus one flush beat when the request spills
  logic [BUF_COUNT_W-1:0] free;
  logic flushing;
  logic take_beat;
  logic take_flush;
  side_t side_in;

  assign dat_ready  = layout_valid && !flushing && (free != '0);
  assign take_beat  = dat_valid && dat_ready;
  assign take_flush = flushing && (free != '0);
  assign layout_pop = take_flush || (take_beat && dat_last && !layout.spill);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flushing <= 1'b0;
    end else if (take_flush) begin
      flushing <= 1'b0;
    end else if (take_beat && dat_last && layout.spill) begin
      flushing <= 1'b1;
    end
  end

  always_comb begin
    side_in.flush = take_flush;
    for (int lane = 0; lane < AXI_BYTES; lane++) begin
      side_in.prev_lanes[lane] = take_flush || (lane < int'(layout.start_lane));
    end
  end

  // realignment to the bus lanes
  logic rotated_valid;
  logic [AXI_DATA_W-1:0] rotated_data;
  side_t rotated_side;
  logic [AXI_DATA_W-1:0] prev_data;
  logic [AXI_DATA_W-1:0] merged;

  uln_dma_rotate #(
      .SIDE_W($bits(side_t)),
      .LEFT  (1'b1)
  ) u_rotate (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(take_beat || take_flush),
      .in_data(dat_data),
      .in_shift(layout.start_lane),
      .in_side(side_in),
      .out_valid(rotated_valid),
      .out_data(rotated_data),
      .out_side(rotated_side)
  );

  always_ff @(posedge clk) begin
    if (rotated_valid && !rotated_side.flush) begin
      prev_data <= rotated_data;
    end
  end

  always_comb begin
    for (int lane = 0; lane < AXI_BYTES; lane++) begin
      merged[8*lane+:8] = rotated_side.prev_lanes[lane] ? prev_data[8*lane+:8]
                                                        : rotated_data[8*lane+:8];
    end
  end

  // beat buffer
  logic [ BUF_ADDR_W-1:0] write_ptr;
  logic [ BUF_ADDR_W-1:0] read_ptr;
  logic [BUF_COUNT_W-1:0] buffered;
  logic [BUF_COUNT_W-1:0] drop_len;
  logic [BUF_COUNT_W-1:0] claim_len;
  logic [ BUF_ADDR_W-1:0] jump;
  logic [ BUF_ADDR_W+1:0] jump_wrapped;

  uln_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(BUF_BEATS)
  ) u_buffer (
      .clk(clk),
      .rd_en(send_beat),
      .rd_addr(read_ptr),
      .rd_data(send_data),
      .wr_en(rotated_valid),
      .wr_addr(write_ptr),
      .wr_data(merged)
  );

  function automatic logic [BUF_ADDR_W-1:0] advance_ptr(input logic [BUF_ADDR_W-1:0] ptr);
    return (ptr == BUF_ADDR_W'(BUF_BEATS - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // a dropped burst moves the read pointer in one step, both wrap cases added in parallel
  assign jump = read_ptr + BUF_ADDR_W'(send_len) + 1'b1;
  assign jump_wrapped = JUMP_W'(read_ptr) + JUMP_W'(send_len) + WRAP_STEP;
  assign drop_len = send_drop ? BUF_COUNT_W'(send_len) : '0;
  assign claim_len = claim_grant ? BUF_COUNT_W'(cand.len) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      buffered <= '0;
      free <= BUF_COUNT_W'(BUF_BEATS);
    end else begin
      if (rotated_valid) begin
        write_ptr <= advance_ptr(write_ptr);
      end
      if (send_beat) begin
        read_ptr <= advance_ptr(read_ptr);
      end else if (send_drop) begin
        read_ptr <= jump_wrapped[BUF_ADDR_W+1] ? jump : jump_wrapped[BUF_ADDR_W-1:0];
      end
      buffered <= buffered + BUF_COUNT_W'(rotated_valid) - BUF_COUNT_W'(claim_grant) - claim_len;
      free <= free + drop_len + BUF_COUNT_W'(send_beat || send_drop) -
          BUF_COUNT_W'(take_beat || take_flush);
    end
  end

  // claim a burst once all its data is buffered
  logic killed;
  logic record_ready;
  logic slot_ready;

  assign killed = kill[cand.slot];
  assign claim_request = cand_valid && (buffered > BUF_COUNT_W'(cand.len)) && record_ready &&
      (killed || slot_ready);
  assign claim_drop = killed;
  assign claim_burst = cand;
  assign cand_take = claim_grant;

  // bursts in client order until retired
  logic record_valid;
  logic retire;
  record_t record;

  uln_fifo #(
      .WIDTH($bits(record_t)),
      .DEPTH(QUEUE_BURSTS)
  ) u_records (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(claim_grant),
      .push_ready(record_ready),
      .push_data({killed, cand.req_last, cand.slot}),
      .pop_valid(record_valid),
      .pop_ready(retire),
      .pop_data(record),
      .count(record_count)
  );

  // slot of each burst on the bus
  logic [SLOT_W-1:0] slot_head;

  uln_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(QUEUE_BURSTS)
  ) u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(claim_grant && !killed),
      .push_ready(slot_ready),
      .push_data(cand.slot),
      .pop_valid(slot_valid),
      .pop_ready(b_valid),
      .pop_data(slot_head),
      .count(slot_count)
  );

  always_comb begin
    error_slots = '0;
    if (b_valid && b_error) begin
      error_slots[slot_head] = 1'b1;
    end
  end

  // responses wait here until their record is at the head
  logic resp_valid;
  logic resp_error;

  uln_fifo #(
      .WIDTH(1),
      .DEPTH(QUEUE_BURSTS)
  ) u_responses (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(b_valid),
      .push_ready(resp_ready),
      .push_data(b_error),
      .pop_valid(resp_valid),
      .pop_ready(retire && !record.skipped),
      .pop_data(resp_error),
      .count(resp_count)
  );

  // one done per request, in order
  logic failed;
  logic retire_error;

  assign retire = record_valid && (record.skipped || resp_valid);
  assign retire_error = record.skipped || resp_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      failed <= 1'b0;
      done_valid <= 1'b0;
      done_error <= 1'b0;
    end else begin
      done_valid <= retire && record.req_last;
      done_error <= retire && record.req_last && (failed || retire_error);
      if (retire) begin
        failed <= !record.req_last && (failed || retire_error);
      end
    end
  end

  // requests open per slot
  logic [OPEN_W-1:0] open_count[MAX_JOB_SLOTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < MAX_JOB_SLOTS; slot++) begin
        open_count[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < MAX_JOB_SLOTS; slot++) begin
        open_count[slot] <= open_count[slot] +
            OPEN_W'(req_valid && req_ready && (req_slot == SLOT_W'(slot))) -
            OPEN_W'(retire && record.req_last && (record.slot == SLOT_W'(slot)));
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < MAX_JOB_SLOTS; slot++) begin
      busy_slots[slot] = COUNT_BUSY && (open_count[slot] != '0);
    end
  end

  assign busy = split_busy || layout_valid || flushing || record_valid ||
      (free != BUF_COUNT_W'(BUF_BEATS));

endmodule
