module uln_harq_combine
  import uln_pkg::*;
  import uln_harq_pkg::*;
#(
    parameter int unsigned LANES = 384
) (
    input logic clk,
    input logic rst_n,

    // block commands from the sequencer and their completions
    uln_fill_if.path fill_in,
    uln_fill_if.seq  fill_out,

    // combine port of the cores' channel memories
    uln_chan_fill_if.path bank,

    // harq master clients
    uln_dma_rd_if.client harq_rd,
    uln_dma_wr_if.client harq_wr,

    input uln_job_t slot_job[MAX_JOB_SLOTS],
    input logic [MAX_JOB_SLOTS-1:0] kill,
    input logic [AXI_ADDR_W-1:0] harq_base,
    input logic [31:0] harq_stride
);

  localparam int unsigned QUEUE_DEPTH = BLOCKS_IN_FLIGHT;

  // commands go to the input path at once while a bank is free to track
  logic [IN_FLIGHT_W-1:0] in_flight;
  logic block_push_ready;
  logic room;
  logic cmd_take;
  harq_block_t cmd_block;

  assign room = rst_n && block_push_ready && (in_flight < IN_FLIGHT_W'(BLOCKS_IN_FLIGHT));
  assign cmd_take = fill_in.cmd_valid && fill_out.cmd_ready && room;

  assign fill_out.cmd_valid = fill_in.cmd_valid && room;
  assign fill_out.cmd_slot = fill_in.cmd_slot;
  assign fill_out.cmd_core = fill_in.cmd_core;
  assign fill_out.cmd_bank = fill_in.cmd_bank;
  assign fill_out.cmd_params = fill_in.cmd_params;
  assign fill_out.cmd_llr_addr = fill_in.cmd_llr_addr;
  assign fill_out.cmd_csi_addr = fill_in.cmd_csi_addr;
  assign fill_out.cmd_csi_en = fill_in.cmd_csi_en;
  assign fill_out.cmd_scale = fill_in.cmd_scale;
  assign fill_in.cmd_ready = fill_out.cmd_ready && room;

  always_comb begin
    cmd_block.slot = fill_in.cmd_slot;
    cmd_block.core = fill_in.cmd_core;
    cmd_block.bank = fill_in.cmd_bank;
    cmd_block.harq = slot_job[fill_in.cmd_slot].desc.harq_en;
    cmd_block.first = slot_job[fill_in.cmd_slot].desc.harq_first;
    cmd_block.pid = slot_job[fill_in.cmd_slot].desc.harq_pid;
    cmd_block.block = fill_in.cmd_params.block;
    cmd_block.zc = fill_in.cmd_params.zc;
    cmd_block.ncb = fill_in.cmd_params.ncb;
    cmd_block.k_prime = fill_in.cmd_params.k_prime;
    cmd_block.k = fill_in.cmd_params.k;
    cmd_block.format = fill_in.cmd_params.harq_format;
    cmd_block.block_bytes = fill_in.cmd_params.harq_block_bytes;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + IN_FLIGHT_W'(cmd_take) - IN_FLIGHT_W'(fill_in.done_valid);
    end
  end

  // accepted blocks
  logic block_valid;
  logic block_ready;
  harq_block_t block_head;

  uln_fifo #(
      .WIDTH($bits(harq_block_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_blocks (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(cmd_take),
      .push_ready(block_push_ready),
      .push_data(cmd_block),
      .pop_valid(block_valid),
      .pop_ready(block_ready),
      .pop_data(block_head),
      // verilator lint_off PINCONNECTEMPTY
      // every queue holds at most the blocks in flight, so its level is not needed
      .count()
      // verilator lint_on PINCONNECTEMPTY
  );

  // soft-buffer address of each block
  logic region_valid;
  logic region_ready;
  harq_pass_t region_out;

  uln_harq_region u_region (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(block_valid),
      .in_ready(block_ready),
      .in_block(block_head),
      .out_valid(region_valid),
      .out_ready(region_ready),
      .out_pass(region_out),
      .harq_base(harq_base),
      .harq_stride(harq_stride)
  );

  // split towards the pass and, for a combining block, the early reads
  logic region_reads;
  logic pass_push_ready;
  logic read_push_ready;
  harq_read_t region_read;

  assign region_reads = region_out.info.harq && !region_out.info.first;
  assign region_ready = pass_push_ready && (read_push_ready || !region_reads);

  always_comb begin
    region_read.slot = region_out.info.slot;
    region_read.zc = region_out.info.zc;
    region_read.ncb = region_out.info.ncb;
    region_read.format = region_out.info.format;
    region_read.region = region_out.region;
  end

  logic pass_valid;
  logic pass_take;
  harq_pass_t pass_head;

  uln_fifo #(
      .WIDTH($bits(harq_pass_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_pass_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(region_valid && region_ready),
      .push_ready(pass_push_ready),
      .push_data(region_out),
      .pop_valid(pass_valid),
      .pop_ready(pass_take),
      .pop_data(pass_head),
      // verilator lint_off PINCONNECTEMPTY
      // every queue holds at most the blocks in flight, so its level is not needed
      .count()
      // verilator lint_on PINCONNECTEMPTY
  );

  logic read_valid;
  logic read_take;
  harq_read_t read_head;

  uln_fifo #(
      .WIDTH($bits(harq_read_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_read_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(region_valid && region_ready && region_reads),
      .push_ready(read_push_ready),
      .push_data(region_read),
      .pop_valid(read_valid),
      .pop_ready(read_take),
      .pop_data(read_head),
      // verilator lint_off PINCONNECTEMPTY
      // every queue holds at most the blocks in flight, so its level is not needed
      .count()
      // verilator lint_on PINCONNECTEMPTY
  );

  // read requests run ahead of the pass
  logic count_valid;
  logic count_ready;
  logic [COL_W-1:0] count;

  uln_harq_reader u_reader (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(read_valid),
      .in_ready(read_take),
      .in_read(read_head),
      .req_valid(harq_rd.req_valid),
      .req_ready(harq_rd.req_ready),
      .req_addr(harq_rd.req_addr),
      .req_len(harq_rd.req_len),
      .req_slot(harq_rd.req_slot),
      .count_valid(count_valid),
      .count_ready(count_ready),
      .count(count),
      .kill(kill)
  );

  logic issued_valid;
  logic issued_take;
  logic [COL_W-1:0] issued_count;

  uln_fifo #(
      .WIDTH(COL_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_issued (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(count_valid),
      .push_ready(count_ready),
      .push_data(count),
      .pop_valid(issued_valid),
      .pop_ready(issued_take),
      .pop_data(issued_count),
      // verilator lint_off PINCONNECTEMPTY
      // every queue holds at most the blocks in flight, so its level is not needed
      .count()
      // verilator lint_on PINCONNECTEMPTY
  );

  // input path reports, one per command and never held back
  // verilator lint_off UNUSEDSIGNAL
  // read only by the bound checker, the in-flight limit keeps this queue from filling
  logic loaded_push_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic loaded_valid;
  harq_loaded_t loaded_in;
  harq_loaded_t loaded_head;

  assign loaded_in.top_col = fill_out.done_top_col;
  assign loaded_in.written = fill_out.done_written;

  uln_fifo #(
      .WIDTH($bits(harq_loaded_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_loaded (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(fill_out.done_valid),
      .push_ready(loaded_push_ready),
      .push_data(loaded_in),
      .pop_valid(loaded_valid),
      .pop_ready(pass_take),
      .pop_data(loaded_head),
      // verilator lint_off PINCONNECTEMPTY
      // every queue holds at most the blocks in flight, so its level is not needed
      .count()
      // verilator lint_on PINCONNECTEMPTY
  );

  // combining pass
  uln_harq_pass #(
      .LANES(LANES)
  ) u_pass (
      .clk(clk),
      .rst_n(rst_n),
      .block_valid(pass_valid),
      .block_take(pass_take),
      .block(pass_head),
      .loaded_valid(loaded_valid),
      .loaded(loaded_head),
      .count_valid(issued_valid),
      .count_take(issued_take),
      .count(issued_count),
      .done_valid(fill_in.done_valid),
      .done_core(fill_in.done_core),
      .done_bank(fill_in.done_bank),
      .done_top_col(fill_in.done_top_col),
      .done_written(fill_in.done_written),
      .bank(bank),
      .rsp_valid(harq_rd.rsp_valid),
      .rsp_ready(harq_rd.rsp_ready),
      .rsp_data(harq_rd.rsp_data),
      .rsp_last(harq_rd.rsp_last),
      .rsp_error(harq_rd.rsp_error),
      .harq_wr(harq_wr),
      .kill(kill)
  );

endmodule
