`default_nettype none

module uln_seg_chk_calc
  import uln_pkg::*;
#(
    parameter int unsigned LANES = 384
) (
    input logic clk,
    input logic rst_n,
    input logic job_valid,
    input logic job_ready,
    input logic [SLOT_W-1:0] job_slot,
    input uln_job_t job,
    input logic blk_valid,
    input logic blk_ready,
    input uln_tok_kind_e blk_kind,
    input logic [SLOT_W-1:0] blk_slot,
    input uln_blk_params_t blk_params,
    input logic [31:0] blk_llr_offset,
    input logic [31:0] blk_csi_offset,
    input logic [7:0] blk_end_status
);

  logic blk_fire;
  logic job_fire;

  assign blk_fire = blk_valid && blk_ready;
  assign job_fire = job_valid && job_ready;

  // handshakes
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job_ready |=> job_valid && $stable(
      job_slot
  ) && $stable(
      job
  ));

  a_blk_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      blk_valid && !blk_ready |=> blk_valid && $stable(
      blk_kind
  ) && $stable(
      blk_slot
  ) && $stable(
      blk_params
  ) && $stable(
      blk_llr_offset
  ) && $stable(
      blk_csi_offset
  ) && $stable(
      blk_end_status
  ));

  // per slot token order
  logic [MAX_JOB_SLOTS-1:0] active;
  logic [MAX_JOB_SLOTS-1:0] slot_harq;
  logic [BLOCK_W-1:0] next_block[MAX_JOB_SLOTS];
  logic [31:0] next_llr[MAX_JOB_SLOTS];
  logic [HARQ_FMT_W-1:0] first_format[MAX_JOB_SLOTS];
  logic [N_W-1:0] first_bytes[MAX_JOB_SLOTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= '0;
      slot_harq <= '0;
      for (int s = 0; s < int'(MAX_JOB_SLOTS); s++) begin
        next_block[s] <= '0;
        next_llr[s] <= '0;
        first_format[s] <= '0;
        first_bytes[s] <= '0;
      end
    end else begin
      if (blk_fire && blk_kind == TOK_BLOCK) begin
        next_block[blk_slot] <= blk_params.block + 1'b1;
        next_llr[blk_slot]   <= blk_llr_offset + 32'(blk_params.e);
        if (blk_params.block == '0) begin
          first_format[blk_slot] <= blk_params.harq_format;
          first_bytes[blk_slot]  <= blk_params.harq_block_bytes;
        end
      end
      if (blk_fire && blk_kind == TOK_JOB_END) begin
        active[blk_slot] <= 1'b0;
        next_block[blk_slot] <= '0;
        next_llr[blk_slot] <= '0;
      end
      if (job_fire) begin
        active[job_slot] <= 1'b1;
        slot_harq[job_slot] <= job.desc.harq_en;
      end
    end
  end

  a_dispatch_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) job_fire |-> !active[job_slot]);

  a_token_slot_active :
  assert property (@(posedge clk) disable iff (!rst_n) blk_fire |-> active[blk_slot]);

  a_block_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      blk_fire && blk_kind == TOK_BLOCK |->
      blk_params.block == next_block[blk_slot] && blk_params.block < blk_params.blocks);

  a_blocks_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      blk_fire && blk_kind == TOK_BLOCK |-> blk_llr_offset == next_llr[blk_slot]);

  a_job_end_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      blk_fire && blk_kind == TOK_JOB_END && blk_end_status == ST_OK |->
      next_block[blk_slot] == blk_params.blocks);

  a_failed_job_no_blocks :
  assert property (@(posedge clk) disable iff (!rst_n)
      blk_fire && blk_kind == TOK_JOB_END &&
      (blk_end_status == ST_DESC_ERROR || blk_end_status == ST_UNSUPPORTED) |->
      next_block[blk_slot] == '0);

  a_end_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      blk_valid && blk_kind == TOK_JOB_END |->
      blk_end_status == ST_OK || blk_end_status == ST_DESC_ERROR ||
      blk_end_status == ST_UNSUPPORTED || blk_end_status == ST_ABORTED);

  // block parameters
  logic [N_W-1:0] k_expect;
  logic [N_W-1:0] n_expect;

  always_comb begin
    k_expect = blk_params.bg2 ? N_W'(BG2_INFO_COLS) * N_W'(blk_params.zc) :
        N_W'(BG1_INFO_COLS) * N_W'(blk_params.zc);
    n_expect = blk_params.bg2 ? N_W'(BG2_COLS - 2) * N_W'(blk_params.zc) :
        N_W'(BG1_COLS - 2) * N_W'(blk_params.zc);
  end

  a_block_params :
  assert property (@(posedge clk) disable iff (!rst_n)
      blk_valid && blk_kind == TOK_BLOCK |->
      blk_params.zc <= ZC_W'(LANES) && blk_params.zc >= ZC_W'(2) &&
      blk_params.k_prime <= blk_params.k && N_W'(blk_params.k) == k_expect &&
      blk_params.n == n_expect && blk_params.ncb <= blk_params.n &&
      (blk_params.k0 == '0 || blk_params.k0 < blk_params.ncb) &&
      blk_params.blocks <= BLOCK_W'(MAX_BLOCKS) &&
      blk_params.tb_crc_in_block == (blk_params.blocks == BLOCK_W'(1)) &&
      blk_params.zc == (ZC_W'(blk_params.zc_a) << blk_params.zc_j));

  // soft-buffer layout, worked out here with divides since this is never synthesized
  int unsigned code_bits;
  int unsigned columns;
  int unsigned last_lanes;
  int unsigned data_bytes;

  always_comb begin
    unique case (blk_params.harq_format)
      HARQ_FMT_6BIT: code_bits = 6;
      HARQ_FMT_4BIT: code_bits = 4;
      default: code_bits = 8;
    endcase
    columns = 1;
    if (blk_params.zc != '0) begin
      columns = (int'(blk_params.ncb) + int'(blk_params.zc) - 1) / int'(blk_params.zc);
    end
    last_lanes = int'(blk_params.ncb) - (columns - 1) * int'(blk_params.zc);
    data_bytes = (columns - 1) * ((code_bits * int'(blk_params.zc) + 7) / 8) +
        (code_bits * last_lanes + 7) / 8;
  end

  a_harq_format_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      blk_valid && blk_kind == TOK_BLOCK |-> blk_params.harq_format != HARQ_FMT_W'(3));

  a_harq_off_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      blk_valid && blk_kind == TOK_BLOCK && !slot_harq[blk_slot] |->
      blk_params.harq_format == '0 && blk_params.harq_block_bytes == '0);

  a_harq_bytes_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      blk_valid && blk_kind == TOK_BLOCK && slot_harq[blk_slot] |->
      blk_params.harq_block_bytes[5:0] == '0 && 32'(blk_params.harq_block_bytes) >= data_bytes);

  a_harq_bytes_least :
  assert property (@(posedge clk) disable iff (!rst_n)
      blk_valid && blk_kind == TOK_BLOCK && slot_harq[blk_slot] |->
      32'(blk_params.harq_block_bytes) < data_bytes + 64);

  a_harq_format_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      blk_valid && blk_kind == TOK_BLOCK && blk_params.block != '0 |->
      blk_params.harq_format == first_format[blk_slot] &&
      blk_params.harq_block_bytes == first_bytes[blk_slot]);

endmodule

`default_nettype wire
