`default_nettype none

module uln_encpath_chk
  import uln_pkg::*;
#(
    parameter  int unsigned LANES   = 384,
    localparam int unsigned GROUP_W = 16
) (
    input logic clk,
    input logic rst_n,

    // tokens
    input logic blk_valid,
    input logic blk_ready,
    input logic [1:0] blk_kind,
    input logic [SLOT_W-1:0] blk_slot,
    input uln_blk_params_t blk_params,
    input logic [7:0] blk_end_status,

    // payload read
    input logic rd_req_valid,
    input logic rd_req_ready,
    input logic [AXI_ADDR_W-1:0] rd_req_addr,
    input logic [DMA_LEN_W-1:0] rd_req_len,
    input logic [SLOT_W-1:0] rd_req_slot,

    // coded-bit write
    input logic wr_req_valid,
    input logic wr_req_ready,
    input logic [AXI_ADDR_W-1:0] wr_req_addr,
    input logic [DMA_LEN_W-1:0] wr_req_len,
    input logic [SLOT_W-1:0] wr_req_slot,
    input logic wr_dat_valid,
    input logic wr_dat_ready,
    input logic [AXI_DATA_W-1:0] wr_dat_data,
    input logic [BEAT_COUNT_W-1:0] wr_dat_count,
    input logic wr_dat_last,

    // result
    input logic done_valid,
    input logic done_ready,
    input logic [SLOT_W-1:0] done_slot,
    input uln_job_result_t done_result,

    // encoder core
    input logic load_valid,
    input logic load_ready,
    input logic [LANES-1:0] load_data,
    input logic load_last,
    input logic [SLOT_W-1:0] load_slot,
    input logic cw_valid,
    input logic [BLOCK_W-1:0] cw_block,
    input logic [SLOT_W-1:0] cw_slot,
    input logic cw_rd_en,
    input logic cw_release,
    input logic ctx_take,
    input logic [SLOT_W-1:0] ctx_slot,
    input logic [BLOCK_W-1:0] ctx_block,

    // internal queues written without a ready check
    input logic run_push,
    input logic [3:0] run_count,
    input logic group_push,
    input logic group_room,
    input logic tok_push,
    input logic tok_room,
    input logic [3:0] run_qm,
    input logic run_valid,

    // internal stages
    input logic ctx_valid,
    input logic ctx_ready,
    input logic [SLOT_W-1:0] ctx_head_slot,
    input logic [BLOCK_W-1:0] ctx_head_block,
    input logic chunk_valid,
    input logic chunk_ready,
    input logic [9:0] chunk_len,
    input logic chunk_job_end,
    input logic [9:0] window_pos,
    input logic [8:0] pack_fill
);

  // handshakes hold their payload until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      blk_valid && !blk_ready |=> blk_valid && $stable(
      blk_kind
  ) && $stable(
      blk_slot
  ) && $stable(
      blk_params
  ) && $stable(
      blk_end_status
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req_addr
  ) && $stable(
      rd_req_len
  ) && $stable(
      rd_req_slot
  ));

  assert property (@(posedge clk) disable iff (!rst_n) rd_req_valid |-> rd_req_len != '0);

  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid && !wr_req_ready |=> wr_req_valid && $stable(
      wr_req_addr
  ) && $stable(
      wr_req_len
  ) && $stable(
      wr_req_slot
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
      wr_dat_valid && !wr_dat_ready |=> wr_dat_valid && $stable(
      wr_dat_data
  ) && $stable(
      wr_dat_count
  ) && $stable(
      wr_dat_last
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && !done_ready |=> done_valid && $stable(
      done_slot
  ) && $stable(
      done_result
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
      load_valid && !load_ready |=> load_valid && $stable(
      load_data
  ) && $stable(
      load_last
  ) && $stable(
      load_slot
  ));

  // beats of a request add up to its length, and only the last beat is short
  logic [GROUP_W-1:0] wr_bytes;
  logic wr_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_bytes <= '0;
      wr_open  <= 1'b0;
    end else begin
      if (wr_req_valid && wr_req_ready) begin
        wr_bytes <= GROUP_W'(wr_req_len);
        wr_open  <= 1'b1;
      end else if (wr_dat_valid && wr_dat_ready) begin
        wr_bytes <= wr_bytes - GROUP_W'(wr_dat_count);
        if (wr_dat_last) wr_open <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      wr_dat_valid |-> wr_open && wr_dat_count != '0 && 32'(wr_dat_count) <= 32'(AXI_BYTES));

  assert property (@(posedge clk) disable iff (!rst_n)
      wr_dat_valid |-> (wr_dat_last == (GROUP_W'(wr_dat_count) == wr_bytes)));

  assert property (@(posedge clk) disable iff (!rst_n)
      wr_dat_valid && !wr_dat_last |-> 32'(wr_dat_count) == 32'(AXI_BYTES));

  assert property (@(posedge clk) disable iff (!rst_n) wr_req_valid |-> !wr_open);

  // the selection reads only a held coded block, and takes the block the core holds
  assert property (@(posedge clk) disable iff (!rst_n) cw_rd_en |-> cw_valid);

  assert property (@(posedge clk) disable iff (!rst_n) cw_release |-> cw_valid);

  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_take && cw_valid |-> cw_slot == ctx_slot && cw_block == ctx_block);

  // queues pushed on credit never overflow
  assert property (@(posedge clk) disable iff (!rst_n) run_push |-> run_count < 4'd8);

  assert property (@(posedge clk) disable iff (!rst_n) group_push |-> group_room);

  assert property (@(posedge clk) disable iff (!rst_n) tok_push |-> tok_room);

  assert property (@(posedge clk) disable iff (!rst_n)
      run_valid |-> run_qm inside {4'd1, 4'd2, 4'd4, 4'd6, 4'd8});

  // internal stages hold their output until taken, and positions stay inside their beat
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_valid && !ctx_ready |=> ctx_valid && $stable(
      ctx_head_slot
  ) && $stable(
      ctx_head_block
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
      chunk_valid && !chunk_ready |=> chunk_valid && $stable(
      chunk_len
  ) && $stable(
      chunk_job_end
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
      chunk_valid && !chunk_job_end |-> chunk_len != '0 && 32'(chunk_len) <= 32'(AXI_DATA_W));

  assert property (@(posedge clk) disable iff (!rst_n) 32'(window_pos) < 32'(AXI_DATA_W));

  assert property (@(posedge clk) disable iff (!rst_n) 32'(pack_fill) < 32'(AXI_DATA_W));

  // no transfer is taken in reset, and none is offered in the cycle after a reset cycle
  assert property (@(posedge clk) !rst_n |-> !blk_ready);

  assert property (@(posedge clk)
      !rst_n |=> !rd_req_valid && !wr_req_valid && !wr_dat_valid && !done_valid);

endmodule

`default_nettype wire
