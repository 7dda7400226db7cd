module uln_enc_path
  import uln_pkg::*;
  import uln_rm_pkg::*;
#(
    parameter int unsigned LANES = 384
) (
    input logic clk,
    input logic rst_n,

    uln_blk_if.sink blk,
    input uln_job_t slot_job[MAX_JOB_SLOTS],
    input logic [MAX_JOB_SLOTS-1:0] kill,

    uln_dma_rd_if.client tb_rd,
    uln_dma_wr_if.client coded_wr,

    uln_job_done_if.source done
);

  // queue levels stay open, room is checked at every push
  /* verilator lint_off PINCONNECTEMPTY */

  localparam int unsigned TOKEN_DEPTH = 4;
  localparam int unsigned ENTRY_DEPTH = 8;
  localparam int unsigned MARK_W = 16;

  // token intake, the payload read goes out with a job's first block
  logic hold_valid;
  logic hold_read;
  enc_token_t hold;
  logic job_open;
  logic job_read;
  logic blk_first;
  logic blk_read;
  logic read_room;
  logic token_room;
  logic token_push;

  assign blk.ready = rst_n && !hold_valid;
  assign blk_first = (blk.kind == TOK_BLOCK) && !job_open;
  assign blk_read = blk_first && !kill[blk.slot];

  assign tb_rd.req_valid = hold_valid && hold_read && read_room;
  assign tb_rd.req_addr = slot_job[hold.slot].desc.in_addr[AXI_ADDR_W-1:0];
  assign tb_rd.req_len = DMA_LEN_W'(slot_job[hold.slot].desc.tbs[TBS_W-1:3]);
  assign tb_rd.req_slot = hold.slot;
  assign token_push = hold_valid && !hold_read && token_room;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
      hold_read  <= 1'b0;
      job_open   <= 1'b0;
      job_read   <= 1'b0;
    end else begin
      if (blk.valid && blk.ready) begin
        hold_valid <= 1'b1;
        hold_read  <= blk_read;
        if (blk.kind == TOK_JOB_END) begin
          job_open <= 1'b0;
        end else begin
          job_open <= 1'b1;
          if (blk_first) begin
            job_read <= blk_read;
          end
        end
      end else begin
        if (tb_rd.req_valid && tb_rd.req_ready) begin
          hold_read <= 1'b0;
        end
        if (token_push) begin
          hold_valid <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (blk.valid && blk.ready) begin
      hold.job_end <= (blk.kind == TOK_JOB_END);
      hold.read <= blk_first ? blk_read : (job_open && job_read);
      hold.slot <= blk.slot;
      hold.end_status <= blk.end_status;
      hold.params <= blk.params;
    end
  end

  logic tok_valid;
  logic tok_ready;
  enc_token_t tok;

  uln_fifo #(
      .WIDTH($bits(enc_token_t)),
      .DEPTH(TOKEN_DEPTH)
  ) u_tokens (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(token_push),
      .push_ready(token_room),
      .push_data(hold),
      .pop_valid(tok_valid),
      .pop_ready(tok_ready),
      .pop_data(tok),
      .count()
  );

  // a read error spoils the rest of the job's output until its result is reported
  logic [MAX_JOB_SLOTS-1:0] poison;
  logic [MAX_JOB_SLOTS-1:0] drop;
  logic error_valid;
  logic [SLOT_W-1:0] error_slot;

  assign drop = kill | poison;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      poison <= '0;
    end else begin
      for (int slot = 0; slot < int'(MAX_JOB_SLOTS); slot++) begin
        if (error_valid && error_slot == SLOT_W'(slot)) begin
          poison[slot] <= 1'b1;
        end else if (done.valid && done.ready && done.slot == SLOT_W'(slot)) begin
          poison[slot] <= 1'b0;
        end
      end
    end
  end

  // segmentation and the encoder core
  logic load_valid;
  logic load_ready;
  logic [LANES-1:0] load_data;
  logic load_last;
  uln_blk_params_t load_params;
  logic [SLOT_W-1:0] load_slot;
  logic entry_push_valid;
  logic entry_push_ready;
  rm_entry_t entry_push;

  uln_tb_segment #(
      .LANES(LANES)
  ) u_segment (
      .clk(clk),
      .rst_n(rst_n),
      .tok_valid(tok_valid),
      .tok_ready(tok_ready),
      .tok(tok),
      .read_valid(tb_rd.req_valid && tb_rd.req_ready),
      .read_ready(read_room),
      .read_slot(hold.slot),
      .read_crc24(hold.params.tb_crc24),
      .rsp_valid(tb_rd.rsp_valid),
      .rsp_ready(tb_rd.rsp_ready),
      .rsp_data(tb_rd.rsp_data),
      .rsp_count(tb_rd.rsp_count),
      .rsp_last(tb_rd.rsp_last),
      .rsp_error(tb_rd.rsp_error),
      .kill(kill),
      .error_valid(error_valid),
      .error_slot(error_slot),
      .load_valid(load_valid),
      .load_ready(load_ready),
      .load_data(load_data),
      .load_last(load_last),
      .load_params(load_params),
      .load_slot(load_slot),
      .rm_valid(entry_push_valid),
      .rm_ready(entry_push_ready),
      .rm_entry(entry_push)
  );

  logic cw_valid;
  // the core's copy of the block parameters is compared with the selection's by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  uln_blk_params_t cw_params;
  logic [SLOT_W-1:0] cw_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic cw_rd_en;
  logic [COL_W-1:0] cw_rd_col;
  logic [LANES-1:0] cw_rd_data;
  logic cw_release;

  uln_enc_core #(
      .LANES(LANES)
  ) u_core (
      .clk(clk),
      .rst_n(rst_n),
      .load_valid(load_valid),
      .load_ready(load_ready),
      .load_data(load_data),
      .load_last(load_last),
      .load_params(load_params),
      .load_slot(load_slot),
      .cw_valid(cw_valid),
      .cw_params(cw_params),
      .cw_slot(cw_slot),
      .cw_rd_en(cw_rd_en),
      .cw_rd_col(cw_rd_col),
      .cw_rd_data(cw_rd_data),
      .cw_release(cw_release)
  );

  // blocks and job ends in order, set up ahead of the selection
  logic entry_valid;
  logic entry_ready;
  rm_entry_t entry;

  uln_fifo #(
      .WIDTH($bits(rm_entry_t)),
      .DEPTH(ENTRY_DEPTH)
  ) u_entries (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(entry_push_valid),
      .push_ready(entry_push_ready),
      .push_data(entry_push),
      .pop_valid(entry_valid),
      .pop_ready(entry_ready),
      .pop_data(entry),
      .count()
  );

  logic ctx_valid;
  logic ctx_ready;
  rm_ctx_t ctx;

  uln_rm_setup u_setup (
      .clk(clk),
      .rst_n(rst_n),
      .entry_valid(entry_valid),
      .entry_ready(entry_ready),
      .entry(entry),
      .ctx_valid(ctx_valid),
      .ctx_ready(ctx_ready),
      .ctx(ctx)
  );

  logic run_valid;
  logic run_ready;
  rm_run_t run;

  uln_rm_select #(
      .LANES(LANES)
  ) u_select (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_valid(ctx_valid),
      .ctx_ready(ctx_ready),
      .ctx(ctx),
      .drop(drop),
      .cw_valid(cw_valid),
      .cw_rd_en(cw_rd_en),
      .cw_rd_col(cw_rd_col),
      .cw_rd_data(cw_rd_data),
      .cw_release(cw_release),
      .run_valid(run_valid),
      .run_ready(run_ready),
      .run(run)
  );

  logic chunk_valid;
  logic chunk_ready;
  rm_chunk_t chunk;

  uln_rm_interleave u_interleave (
      .clk(clk),
      .rst_n(rst_n),
      .run_valid(run_valid),
      .run_ready(run_ready),
      .run(run),
      .chunk_valid(chunk_valid),
      .chunk_ready(chunk_ready),
      .chunk(chunk)
  );

  logic beat_valid;
  logic beat_ready;
  enc_beat_t beat;
  logic group_valid;
  logic group_ready;
  logic [GROUP_LEN_W-1:0] group_len;

  uln_enc_pack u_pack (
      .clk(clk),
      .rst_n(rst_n),
      .chunk_valid(chunk_valid),
      .chunk_ready(chunk_ready),
      .chunk(chunk),
      .beat_valid(beat_valid),
      .beat_ready(beat_ready),
      .beat(beat),
      .group_valid(group_valid),
      .group_ready(group_ready),
      .group_len(group_len)
  );

  // coded-bit writer, one request per group once the whole group is queued
  logic [CODED_BYTES_W-1:0] job_offset;
  logic job_dropped;
  logic group_start;
  logic beat_drop;
  logic mark_push;
  uln_job_result_t result;

  // a group leaves the length queue with its last beat, sent or dropped
  assign group_ready = beat_ready && !beat.job_end && beat.group_last;

  always_comb begin
    result = '0;
    result.blocks = beat.blocks;
    if (beat.end_status != ST_OK) begin
      result.status = beat.end_status;
    end else if (poison[beat.slot]) begin
      result.status = ST_BUS_ERROR;
    end else if (kill[beat.slot] || job_dropped) begin
      result.status = ST_ABORTED;
    end else begin
      result.status = ST_OK;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_offset  <= '0;
      job_dropped <= 1'b0;
    end else if (mark_push) begin
      job_offset  <= '0;
      job_dropped <= 1'b0;
    end else begin
      if (group_start) begin
        job_offset <= job_offset + CODED_BYTES_W'(group_len);
      end
      if (beat_drop) begin
        job_dropped <= 1'b1;
      end
    end
  end

  uln_group_writer #(
      .MARK_W(MARK_W)
  ) u_writer (
      .clk(clk),
      .rst_n(rst_n),
      .head_valid(beat_valid),
      .head_job_end(beat.job_end),
      .head_first(beat.group_first),
      .head_last(beat.group_last),
      .head_slot(beat.slot),
      .head_data(beat.data),
      .head_bytes(beat.bytes),
      .head_pop(beat_ready),
      .group_queued(group_valid),
      .group_offset(AXI_ADDR_W'(job_offset)),
      .group_len(DMA_LEN_W'(group_len)),
      .end_ready(1'b1),
      .end_result(result),
      .group_start(group_start),
      .beat_drop(beat_drop),
      .end_take(mark_push),
      .slot_job(slot_job),
      .drop(drop),
      .finish_ready(1'b1),
      .finish(),
      .issued(),
      .retired(),
      .out_wr(coded_wr),
      .done(done)
  );

  // error responses reach the front end through the data mover
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{blk.llr_offset, blk.csi_offset};
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
