module uln_cb_concat
  import uln_pkg::*;
  import uln_cb_pkg::*;
#(
    parameter int unsigned LANES = 384
) (
    input logic clk,
    input logic rst_n,
    uln_cb_if.concat cb,
    input uln_job_t slot_job[MAX_JOB_SLOTS],
    input logic [MAX_JOB_SLOTS-1:0] kill,
    uln_dma_wr_if.client out_wr,
    uln_dma_wr_if.client report_wr,
    uln_job_done_if.source done
);

  // queue levels and ready outputs stay open where credits or bank counts bound the queue
  /* verilator lint_off PINCONNECTEMPTY */

  localparam int unsigned CORE_ID_W = (DEC_CORES > 1) ? $clog2(DEC_CORES) : 1;
  localparam int unsigned SLICE_W = 256;
  localparam int unsigned SLICES = (LANES + SLICE_W - 1) / SLICE_W;
  localparam int unsigned SLICE_IDX_W = (SLICES > 1) ? $clog2(SLICES) : 1;
  localparam int unsigned BITS_W = $clog2(SLICE_W + 1);
  localparam int unsigned BEAT_POS_W = $clog2(AXI_DATA_W);
  // the beat queue stays within the 4,096-bit limit for arrays built from flops
  localparam int unsigned BEAT_DEPTH = 6;
  localparam int unsigned REPORT_DEPTH = 4;
  localparam int unsigned SUMMARY_DEPTH = 4;
  localparam int unsigned CREDIT_W = 5;

  // one entry of the read and pack pipeline
  typedef struct packed {
    op_kind_e kind;
    logic [SLOT_W-1:0] slot;
    logic [SLICE_IDX_W-1:0] slice;
    logic [BITS_W-1:0] bits;
    logic flush;
    logic beat_credit;
    logic report_credit;
    logic report_en;
    logic [BLOCK_W-1:0] block;
    uln_blk_status_t status;
    logic [PAYLOAD_BYTES_W-1:0] payload_bytes;
  } op_t;

  // issue state
  typedef enum logic [1:0] {
    IDLE,
    SETUP,
    READ,
    BLOCK_END
  } state_e;

  state_e state;

  logic [SLOT_W-1:0] blk_slot;
  logic [CORE_ID_W-1:0] blk_core;
  logic [BLOCK_W-1:0] blk_index;
  uln_blk_status_t blk_status;
  logic blk_report_en;
  logic [K_W-1:0] keep_raw;
  logic [TBS_W-1:0] job_total;
  logic [TBS_W-1:0] job_pos;
  logic [TBS_W-1:0] job_left;
  logic [TBS_W-1:0] stream_left;
  logic job_fresh;
  logic [K_W-1:0] keep;
  logic job_last;
  logic [SLICE_IDX_W-1:0] last_slice;
  logic [BITS_W-1:0] last_bits;
  logic [PAYLOAD_BYTES_W-1:0] payload_bytes;

  logic [K_W-1:0] block_left;
  logic [4:0] col;
  logic [SLICE_IDX_W-1:0] slice;
  logic [BITS_W-1:0] nominal;
  logic [BEAT_POS_W-1:0] beat_pos;

  // job accumulators
  logic job_killed;
  logic job_flushed;
  logic job_crc24;
  logic job_single_crc_ok;
  logic [7:0] job_failed;
  logic [7:0] job_iter_max;
  logic [31:0] job_iter_total;
  logic job_retry_used;

  // credits for the queues at the end of the pipeline
  logic [$clog2(BEAT_DEPTH + 1)-1:0] beat_count;
  logic [$clog2(REPORT_DEPTH + 1)-1:0] report_count;
  logic [CREDIT_W-1:0] beat_reserved;
  logic [CREDIT_W-1:0] report_reserved;
  logic beat_credit_ok;
  logic report_credit_ok;
  logic summary_room;

  assign beat_credit_ok   = (CREDIT_W'(beat_count) + beat_reserved) < CREDIT_W'(BEAT_DEPTH);
  assign report_credit_ok = (CREDIT_W'(report_count) + report_reserved) < CREDIT_W'(REPORT_DEPTH);

  // item intake
  logic item_take;
  logic item_live;
  logic item_killed;
  logic end_ok;

  assign end_ok = beat_credit_ok && report_credit_ok && summary_room;
  assign cb.item_ready = (state == IDLE) && (!cb.item_end || end_ok);
  assign item_take = cb.item_valid && cb.item_ready;
  assign item_killed = kill[cb.item_slot] || cb.item_status.dropped;
  assign item_live = item_take && !cb.item_end && !item_killed;

  // slice step
  logic slice_last;
  logic [BITS_W-1:0] slice_bits;
  logic [BEAT_POS_W:0] beat_sum;
  logic slice_issue;
  logic block_end_issue;

  always_comb begin
    slice_last = (block_left <= K_W'(nominal));
    slice_bits = slice_last ? BITS_W'(block_left) : nominal;
    beat_sum   = {1'b0, beat_pos} + (BEAT_POS_W + 1)'(nominal);
  end

  assign slice_issue = (state == READ) && (!beat_sum[BEAT_POS_W] || beat_credit_ok);
  assign block_end_issue = (state == BLOCK_END) && report_credit_ok &&
      (!job_last || beat_credit_ok);

  // every op that may push a queue entry holds a place for it until stage B
  logic beat_claim;

  assign beat_claim = (item_take && cb.item_end) || (slice_issue && beat_sum[BEAT_POS_W]) ||
      (block_end_issue && job_last);

  // op register
  logic op_valid;
  op_t op;
  logic [4:0] op_col;
  logic res_done;
  logic [CORE_ID_W-1:0] res_core;
  logic summary_push;
  cb_summary_t summary_in;

  assign cb.rd_en = op_valid && (op.kind == OP_SLICE);
  assign cb.rd_core = blk_core;
  assign cb.rd_col = op_col;
  assign cb.res_done = res_done;
  assign cb.res_core = res_core;
  assign summary_push = item_take && cb.item_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= IDLE;
      op_valid <= 1'b0;
      res_done <= 1'b0;
      job_killed <= 1'b0;
      job_flushed <= 1'b0;
      job_fresh <= 1'b1;
      job_pos <= '0;
      job_failed <= '0;
      job_iter_max <= '0;
      job_iter_total <= '0;
      job_retry_used <= 1'b0;
      job_single_crc_ok <= 1'b0;
      job_crc24 <= 1'b0;
    end else begin
      op_valid <= 1'b0;
      res_done <= 1'b0;

      unique case (state)
        IDLE: begin
          if (item_take && cb.item_end) begin
            op_valid <= 1'b1;
            job_killed <= 1'b0;
            job_flushed <= 1'b0;
            job_fresh <= 1'b1;
            job_pos <= '0;
            job_failed <= '0;
            job_iter_max <= '0;
            job_iter_total <= '0;
            job_retry_used <= 1'b0;
          end else if (item_take && item_killed) begin
            job_killed <= 1'b1;
            res_done   <= cb.item_held;
          end else if (item_live) begin
            job_failed <= job_failed + 8'(!cb.item_status.crc_ok);
            if (8'(cb.item_status.iterations) > job_iter_max) begin
              job_iter_max <= 8'(cb.item_status.iterations);
            end
            job_iter_total <= job_iter_total + 32'(cb.item_status.iterations);
            job_retry_used <= job_retry_used || cb.item_status.retried;
            job_single_crc_ok <= cb.item_status.crc_ok;
            job_crc24 <= cb.item_params.tb_crc24;
            state <= SETUP;
          end
        end

        SETUP: begin
          job_fresh <= 1'b0;
          state <= READ;
        end

        READ: begin
          if (slice_issue) begin
            op_valid <= 1'b1;
            if (slice_last) begin
              state <= BLOCK_END;
            end
          end
        end

        BLOCK_END: begin
          if (block_end_issue) begin
            op_valid <= 1'b1;
            res_done <= 1'b1;
            job_pos <= job_pos + TBS_W'(keep);
            job_flushed <= job_flushed || job_last;
            state <= IDLE;
          end
        end

        default: state <= IDLE;
      endcase
    end
  end

  // block geometry, the last slice of a column may be short
  assign stream_left = job_fresh ? job_total : job_left;

  always_ff @(posedge clk) begin
    if (item_live) begin
      blk_slot <= cb.item_slot;
      blk_core <= cb.item_core;
      blk_index <= cb.item_params.block;
      blk_status <= cb.item_status;
      blk_report_en <= slot_job[cb.item_slot].desc.report_en;
      payload_bytes <= slot_job[cb.item_slot].desc.tbs[TBS_W-1:3];
      job_total <= slot_job[cb.item_slot].desc.tbs[TBS_W-1:0] +
          (cb.item_params.tb_crc24 ? TBS_W'(24) : TBS_W'(16));
      keep_raw <= cb.item_params.k_prime - (cb.item_params.tb_crc_in_block ? K_W'(0) : K_W'(24));
      last_slice <= '0;
      last_bits <= BITS_W'(cb.item_params.zc);
      for (int s = 1; s < int'(SLICES); s++) begin
        if (cb.item_params.zc > ZC_W'(s * SLICE_W)) begin
          last_slice <= SLICE_IDX_W'(s);
          last_bits  <= BITS_W'(cb.item_params.zc - ZC_W'(s * SLICE_W));
        end
      end
    end
    if (item_take && !cb.item_end && item_killed) begin
      res_core <= cb.item_core;
    end else if (state == BLOCK_END) begin
      res_core <= blk_core;
    end
  end

  // slice walk
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      keep <= '0;
      block_left <= '0;
      job_last <= 1'b0;
      job_left <= '0;
      col <= '0;
      slice <= '0;
      nominal <= '0;
      beat_pos <= '0;
    end else if (state == SETUP) begin
      keep <= (TBS_W'(keep_raw) < stream_left) ? keep_raw : K_W'(stream_left);
      block_left <= (TBS_W'(keep_raw) < stream_left) ? keep_raw : K_W'(stream_left);
      job_last <= (TBS_W'(keep_raw) >= stream_left);
      job_left <= stream_left;
      col <= '0;
      slice <= '0;
      nominal <= (last_slice == '0) ? last_bits : BITS_W'(SLICE_W);
      beat_pos <= job_pos[BEAT_POS_W-1:0];
    end else if (state == READ && slice_issue) begin
      block_left <= block_left - K_W'(nominal);
      beat_pos   <= beat_sum[BEAT_POS_W-1:0];
      if (slice == last_slice) begin
        slice <= '0;
        col <= col + 1'b1;
        nominal <= (last_slice == '0) ? last_bits : BITS_W'(SLICE_W);
      end else begin
        slice   <= slice + 1'b1;
        nominal <= (slice + 1'b1 == last_slice) ? last_bits : BITS_W'(SLICE_W);
      end
    end else if (state == BLOCK_END && block_end_issue) begin
      job_left <= job_left - TBS_W'(keep);
    end
  end

  // op contents
  always_ff @(posedge clk) begin
    if (item_take && cb.item_end) begin
      op <= '0;
      op.kind <= OP_JOB_END;
      op.slot <= cb.item_slot;
      op.beat_credit <= 1'b1;
      op.report_credit <= 1'b1;
    end else if (state == READ && slice_issue) begin
      op <= '0;
      op.kind <= OP_SLICE;
      op.slot <= blk_slot;
      op.slice <= slice;
      op.bits <= slice_bits;
      op.beat_credit <= beat_sum[BEAT_POS_W];
      op.payload_bytes <= payload_bytes;
      op_col <= col;
    end else if (block_end_issue) begin
      op <= '0;
      op.kind <= OP_BLOCK_END;
      op.slot <= blk_slot;
      op.flush <= job_last;
      op.beat_credit <= job_last;
      op.report_credit <= 1'b1;
      op.report_en <= blk_report_en;
      op.block <= blk_index;
      op.status <= blk_status;
      op.payload_bytes <= payload_bytes;
    end
  end

  always_comb begin
    summary_in.end_status = cb.item_end_status;
    summary_in.blocks = cb.item_params.blocks;
    summary_in.killed = job_killed || kill[cb.item_slot];
    summary_in.single = (cb.item_params.blocks == BLOCK_W'(1));
    summary_in.single_crc_ok = job_single_crc_ok;
    summary_in.crc24 = job_crc24;
    summary_in.crc_sent = job_flushed;
    summary_in.blocks_failed = job_failed;
    summary_in.iter_max = job_iter_max;
    summary_in.iter_total = job_iter_total;
    summary_in.retry_used = job_retry_used;
  end

  // stages D to P, slices packed into beats with the TB CRC alongside
  logic b_valid;
  logic b_end;
  logic [SLOT_W-1:0] b_slot;
  logic [BLOCK_W-1:0] b_block;
  uln_report_t b_word;
  logic b_beat_credit;
  logic b_report_credit;
  logic b_beat_push;
  logic b_report_push;
  logic b_group_first;
  logic b_group_last;
  logic [PAYLOAD_BYTES_W-1:0] b_group_offset;
  logic [GROUP_LEN_W-1:0] b_group_len;
  logic [BEAT_COUNT_W-1:0] b_bytes;
  logic [AXI_DATA_W-1:0] beat_data;
  logic crc_done;
  logic [23:0] crc24;
  logic [15:0] crc16;
  cb_beat_t b_beat;
  cb_report_t b_report;

  uln_cb_pack #(
      .LANES  (LANES),
      .SLICE_W(SLICE_W),
      .op_t   (op_t)
  ) u_pack (
      .clk(clk),
      .rst_n(rst_n),
      .op_valid(op_valid),
      .op(op),
      .rd_data(cb.rd_data),
      .b_valid(b_valid),
      .b_end(b_end),
      .b_slot(b_slot),
      .b_block(b_block),
      .b_word(b_word),
      .b_beat_credit(b_beat_credit),
      .b_report_credit(b_report_credit),
      .b_beat_push(b_beat_push),
      .b_report_push(b_report_push),
      .b_group_first(b_group_first),
      .b_group_last(b_group_last),
      .b_group_offset(b_group_offset),
      .b_group_len(b_group_len),
      .b_bytes(b_bytes),
      .beat_data(beat_data),
      .crc_done(crc_done),
      .crc24(crc24),
      .crc16(crc16)
  );

  // stage B, queue pushes
  cb_summary_t summary;
  // an empty summary queue at a job end is caught by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic summary_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  uln_fifo #(
      .WIDTH($bits(cb_summary_t)),
      .DEPTH(SUMMARY_DEPTH)
  ) u_summary (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(summary_push),
      .push_ready(summary_room),
      .push_data(summary_in),
      .pop_valid(summary_valid),
      .pop_ready(b_valid && b_end),
      .pop_data(summary),
      .count()
  );

  always_comb begin
    b_beat = '0;
    b_beat.slot = b_slot;
    if (b_end) begin
      b_beat.job_end = 1'b1;
      b_beat.data = AXI_DATA_W'(summary);
    end else begin
      b_beat.group_first = b_group_first;
      b_beat.group_last = b_group_last;
      b_beat.group_offset = b_group_offset;
      b_beat.group_len = b_group_len;
      b_beat.bytes = b_bytes;
      b_beat.data = beat_data;
    end
    b_report = '0;
    b_report.job_end = b_end;
    b_report.slot = b_slot;
    b_report.block = b_block;
    b_report.word = b_word;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_reserved   <= '0;
      report_reserved <= '0;
    end else begin
      beat_reserved <= beat_reserved + CREDIT_W'(beat_claim) - CREDIT_W'(b_valid && b_beat_credit);
      report_reserved <= report_reserved + CREDIT_W'((item_take && cb.item_end) ||
          block_end_issue) - CREDIT_W'(b_valid && b_report_credit);
    end
  end

  uln_cb_writer #(
      .BEAT_DEPTH  (BEAT_DEPTH),
      .REPORT_DEPTH(REPORT_DEPTH)
  ) u_writer (
      .clk(clk),
      .rst_n(rst_n),
      .beat_push(b_beat_push),
      .beat_in(b_beat),
      .beat_count(beat_count),
      .report_push(b_report_push),
      .report_in(b_report),
      .report_count(report_count),
      .crc_push(crc_done),
      .crc24_zero(crc24 == '0),
      .crc16_zero(crc16 == '0),
      .slot_job(slot_job),
      .kill(kill),
      .out_wr(out_wr),
      .report_wr(report_wr),
      .done(done)
  );

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
