module uln_dma_rd_client
  import uln_pkg::*;
  import uln_dma_pkg::*;
#(
    parameter int unsigned BUF_BEATS = 128,
    parameter int unsigned QUEUE_BURSTS = MAX_OUTSTANDING,
    parameter int unsigned OUT_DEPTH = 5,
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
    output logic rsp_valid,
    input logic rsp_ready,
    output logic [AXI_DATA_W-1:0] rsp_data,
    output logic [BEAT_COUNT_W-1:0] rsp_count,
    output logic rsp_last,
    output logic rsp_error,

    input logic [MAX_JOB_SLOTS-1:0] kill,

    // address channel
    output logic ar_request,
    input logic ar_grant,
    output uln_dma_burst_t ar_burst,

    // read data of this client
    input logic r_valid,
    input logic [AXI_DATA_W-1:0] r_data,
    input logic r_error,
    input logic r_last,

    output logic [MAX_JOB_SLOTS-1:0] error_slots,
    output logic [MAX_JOB_SLOTS-1:0] busy_slots,
    output logic busy
);

  localparam int unsigned BUF_ADDR_W = $clog2(BUF_BEATS);
  localparam int unsigned BUF_COUNT_W = $clog2(BUF_BEATS + 1);
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_BURSTS + 1);
  localparam int unsigned OPEN_W = $clog2(QUEUE_BURSTS + OUT_DEPTH + 16);

  typedef struct packed {
    logic skipped;
    logic [BURST_LEN_W-1:0] len;
    logic [SLOT_W-1:0] slot;
    logic req_first;
    logic req_last;
    logic [LANE_W-1:0] start_lane;
    logic [BEAT_COUNT_W-1:0] tail_bytes;
    logic flush;
  } entry_t;

  typedef struct packed {
    logic emit;
    logic last;
    logic [BEAT_COUNT_W-1:0] count;
    logic [SLOT_W-1:0] slot;
    logic flush;
    logic use_prev;
    logic error;
    logic [AXI_BYTES-1:0] prev_lanes;
  } side_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic error;
    logic last;
    logic [BEAT_COUNT_W-1:0] count;
    logic [AXI_DATA_W-1:0] data;
  } out_t;

  // verilator lint_off UNUSEDSIGNAL
  // levels and flags that only the bound checker reads
  logic [QUEUE_COUNT_W-1:0] queue_count;
  logic slot_valid;
  logic [QUEUE_COUNT_W-1:0] slot_count;
  logic out_ready;
  logic [OUT_COUNT_W-1:0] out_count;
  // verilator lint_on UNUSEDSIGNAL

  if (BUF_BEATS < MAX_BURST_BEATS) begin : g_too_small
    $error("BUF_BEATS must hold one full burst");
  end

  // burst splitting
  logic cand_valid;
  logic cand_take;
  uln_dma_burst_t cand;
  logic split_busy;

  uln_dma_split u_split (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req_addr(req_addr),
      .req_len(req_len),
      .req_slot(req_slot),
      .burst_valid(cand_valid),
      .burst_take(cand_take),
      .burst(cand),
      .busy(split_busy)
  );

  // issue or skip each burst
  logic killed;
  logic skip_take;
  logic queue_ready;
  logic slot_ready;
  logic [BUF_COUNT_W-1:0] free;
  entry_t cand_entry;

  assign killed = kill[cand.slot];
  assign ar_request = cand_valid && !killed && queue_ready && slot_ready &&
      (free > BUF_COUNT_W'(cand.len));
  assign skip_take = cand_valid && killed && queue_ready;
  assign cand_take = ar_grant || skip_take;
  assign ar_burst = cand;

  always_comb begin
    cand_entry.skipped = killed;
    cand_entry.len = cand.len;
    cand_entry.slot = cand.slot;
    cand_entry.req_first = cand.req_first;
    cand_entry.req_last = cand.req_last;
    cand_entry.start_lane = cand.start_lane;
    cand_entry.tail_bytes = cand.tail_bytes;
    cand_entry.flush = (cand.start_lane != '0) && !cand.spill;
  end

  // bursts in client order
  logic   head_valid;
  logic   head_pop;
  entry_t head;

  uln_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(QUEUE_BURSTS)
  ) u_bursts (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(cand_take),
      .push_ready(queue_ready),
      .push_data(cand_entry),
      .pop_valid(head_valid),
      .pop_ready(head_pop),
      .pop_data(head),
      .count(queue_count)
  );

  // slot of each burst on the bus
  logic [SLOT_W-1:0] slot_head;
  logic burst_error;

  uln_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(QUEUE_BURSTS)
  ) u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(ar_grant),
      .push_ready(slot_ready),
      .push_data(cand.slot),
      .pop_valid(slot_valid),
      .pop_ready(r_valid && r_last),
      .pop_data(slot_head),
      .count(slot_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_error <= 1'b0;
    end else if (r_valid) begin
      burst_error <= !r_last && (burst_error || r_error);
    end
  end

  always_comb begin
    error_slots = '0;
    if (r_valid && r_last && (burst_error || r_error)) begin
      error_slots[slot_head] = 1'b1;
    end
  end

  // beat buffer
  logic [BUF_ADDR_W-1:0] write_ptr;
  logic [BUF_ADDR_W-1:0] read_ptr;
  logic [BUF_COUNT_W-1:0] stored;
  logic read_real;
  logic [AXI_DATA_W:0] ram_data;

  uln_ram_1r1w #(
      .WIDTH(AXI_DATA_W + 1),
      .DEPTH(BUF_BEATS)
  ) u_buffer (
      .clk(clk),
      .rd_en(read_real),
      .rd_addr(read_ptr),
      .rd_data(ram_data),
      .wr_en(r_valid),
      .wr_addr(write_ptr),
      .wr_data({r_error, r_data})
  );

  function automatic logic [BUF_ADDR_W-1:0] advance_ptr(input logic [BUF_ADDR_W-1:0] ptr);
    return (ptr == BUF_ADDR_W'(BUF_BEATS - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // room is taken when the burst is issued and given back as each beat leaves the buffer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      stored <= '0;
      free <= BUF_COUNT_W'(BUF_BEATS);
    end else begin
      if (r_valid) begin
        write_ptr <= advance_ptr(write_ptr);
      end
      if (read_real) begin
        read_ptr <= advance_ptr(read_ptr);
      end
      stored <= stored + BUF_COUNT_W'(r_valid) - BUF_COUNT_W'(read_real);
      free <= free + BUF_COUNT_W'(read_real) - BUF_COUNT_W'(ar_grant) -
          (ar_grant ? BUF_COUNT_W'(cand.len) : '0);
    end
  end

  // beat sequencing
  logic [BURST_LEN_W-1:0] beat_index;
  logic flushing;
  logic [OUT_COUNT_W-1:0] reserved;
  logic credit;
  logic head_end;
  logic beat_emit;
  logic issue_beat;
  logic issue_flush;
  logic token_emit;
  logic token_last;
  logic out_push;
  logic out_pop;

  assign credit = (reserved < OUT_COUNT_W'(OUT_DEPTH));
  assign head_end = (beat_index == head.len);
  assign beat_emit = !(head.req_first && (beat_index == '0) && (head.start_lane != '0));
  assign issue_flush = flushing && credit;
  assign issue_beat = head_valid && !flushing && (head.skipped || (stored != '0)) &&
      (credit || !beat_emit);
  assign read_real = issue_beat && !head.skipped;
  assign head_pop = issue_flush || (issue_beat && head_end && !(head.req_last && head.flush));
  assign token_emit = issue_flush || beat_emit;
  assign token_last = issue_flush || (head_end && head.req_last && !head.flush);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_index <= '0;
      flushing   <= 1'b0;
      reserved   <= '0;
    end else begin
      if (issue_beat) begin
        beat_index <= head_end ? '0 : beat_index + 1'b1;
      end
      if (issue_flush) begin
        flushing <= 1'b0;
      end else if (issue_beat && head_end && head.req_last && head.flush) begin
        flushing <= 1'b1;
      end
      reserved <= reserved + OUT_COUNT_W'((issue_beat || issue_flush) && token_emit) -
          OUT_COUNT_W'(out_pop);
    end
  end

  // token waits one cycle for the buffer read
  typedef struct packed {
    logic skipped;
    logic [LANE_W-1:0] lane;
    logic emit;
    logic last;
    logic [BEAT_COUNT_W-1:0] count;
    logic [SLOT_W-1:0] slot;
    logic flush;
  } token_t;

  logic   token_valid;
  token_t token;
  side_t  rotate_side_in;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      token_valid <= 1'b0;
    end else begin
      token_valid <= issue_beat || issue_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_beat || issue_flush) begin
      token.skipped <= head.skipped && !issue_flush;
      token.lane <= head.start_lane;
      token.emit <= token_emit;
      token.last <= token_last;
      token.count <= token_last ? head.tail_bytes : BEAT_COUNT_W'(AXI_BYTES);
      token.slot <= head.slot;
      token.flush <= issue_flush;
    end
  end

  // lanes below AXI_BYTES - start lane come from the previous beat
  always_comb begin
    rotate_side_in.emit = token.emit;
    rotate_side_in.last = token.last;
    rotate_side_in.count = token.count;
    rotate_side_in.slot = token.slot;
    rotate_side_in.flush = token.flush;
    rotate_side_in.use_prev = token.flush || (token.lane != '0);
    rotate_side_in.error = !token.flush && (token.skipped || ram_data[AXI_DATA_W]);
    for (int lane = 0; lane < AXI_BYTES; lane++) begin
      rotate_side_in.prev_lanes[lane] = token.flush ||
          ((token.lane != '0) && (int'(token.lane) + lane < AXI_BYTES));
    end
  end

  // realignment
  logic rotated_valid;
  logic [AXI_DATA_W-1:0] rotated_data;
  side_t rotated_side;

  uln_dma_rotate #(
      .SIDE_W($bits(side_t)),
      .LEFT  (1'b0)
  ) u_rotate (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(token_valid),
      .in_data(token.skipped ? '0 : ram_data[AXI_DATA_W-1:0]),
      .in_shift(token.lane),
      .in_side(rotate_side_in),
      .out_valid(rotated_valid),
      .out_data(rotated_data),
      .out_side(rotated_side)
  );

  logic [AXI_DATA_W-1:0] prev_data;
  logic prev_error;
  out_t merged;

  always_ff @(posedge clk) begin
    if (rotated_valid && !rotated_side.flush) begin
      prev_data  <= rotated_data;
      prev_error <= rotated_side.error;
    end
  end

  always_comb begin
    for (int lane = 0; lane < AXI_BYTES; lane++) begin
      merged.data[8*lane+:8] = rotated_side.prev_lanes[lane] ? prev_data[8*lane+:8]
                                                             : rotated_data[8*lane+:8];
    end
    merged.error = (rotated_side.use_prev && prev_error) || rotated_side.error;
    merged.last  = rotated_side.last;
    merged.count = rotated_side.count;
    merged.slot  = rotated_side.slot;
  end

  // client output
  out_t out_head;

  assign out_push = rotated_valid && rotated_side.emit;
  assign out_pop  = rsp_valid && rsp_ready;

  uln_fifo #(
      .WIDTH($bits(out_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(out_push),
      .push_ready(out_ready),
      .push_data(merged),
      .pop_valid(rsp_valid),
      .pop_ready(rsp_ready),
      .pop_data(out_head),
      .count(out_count)
  );

  assign rsp_data  = out_head.data;
  assign rsp_count = out_head.count;
  assign rsp_last  = out_head.last;
  assign rsp_error = out_head.error;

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
            OPEN_W'(out_pop && rsp_last && (out_head.slot == SLOT_W'(slot)));
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < MAX_JOB_SLOTS; slot++) begin
      busy_slots[slot] = COUNT_BUSY && (open_count[slot] != '0);
    end
  end

  assign busy = split_busy || head_valid || flushing || (reserved != '0);

endmodule
