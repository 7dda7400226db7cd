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
  localparam int unsigned SLICE_BYTES = SLICE_W / 8;
  localparam int unsigned CHUNKS_PER_BEAT = AXI_DATA_W / SLICE_W;
  localparam int unsigned SLICES = (LANES + SLICE_W - 1) / SLICE_W;
  localparam int unsigned SLICE_IDX_W = (SLICES > 1) ? $clog2(SLICES) : 1;
  localparam int unsigned BITS_W = $clog2(SLICE_W + 1);
  localparam int unsigned CHUNK_BYTES_W = $clog2(SLICE_BYTES + 1);
  localparam int unsigned FILL_W = $clog2(SLICE_W);
  localparam int unsigned BEAT_POS_W = $clog2(AXI_DATA_W);
  // the beat queue stays within the 4,096-bit limit for arrays built from flops
  localparam int unsigned BEAT_DEPTH = 6;
  localparam int unsigned REPORT_DEPTH = 4;
  localparam int unsigned SUMMARY_DEPTH = 4;
  localparam int unsigned CREDIT_W = 5;
  localparam int unsigned PAYLOAD_W = PAYLOAD_BYTES_W + 1;
  localparam logic signed [PAYLOAD_W-1:0] CHUNK_SIGNED = PAYLOAD_W'(SLICE_BYTES);
  localparam logic signed [PAYLOAD_W-1:0] GROUP_SIGNED = PAYLOAD_W'(GROUP_BYTES);

  typedef enum logic [1:0] {
    OP_SLICE,
    OP_BLOCK_END,
    OP_JOB_END
  } op_kind_e;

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

  // stage D, slice out of the returned column
  logic d_valid;
  op_t d_op;
  logic [SLICES*SLICE_W-1:0] column;
  logic [SLICE_W-1:0] d_slice;

  always_comb begin
    logic [SLICE_W-1:0] mask;
    column = (SLICES * SLICE_W)'(cb.rd_data);
    mask = (d_op.bits >= BITS_W'(SLICE_W)) ? '1 : ~({SLICE_W{1'b1}} << d_op.bits);
    d_slice = column[d_op.slice*SLICE_W+:SLICE_W] & mask;
  end

  // stage F, fill level ahead of each slice
  logic f_valid;
  op_t f_op;
  logic [SLICE_W-1:0] f_slice;
  logic [FILL_W-1:0] fill;
  logic [FILL_W:0] fill_sum;

  assign fill_sum = {1'b0, fill} + (FILL_W + 1)'(f_op.bits);

  // stages S1 and S2, shift by the fill in two steps
  logic m_chunk_out;
  logic s1_valid;
  op_t s1_op;
  logic [SLICE_W-1:0] s1_slice;
  logic [FILL_W-1:0] s1_fill;
  logic s1_cross;
  logic s2_valid;
  op_t s2_op;
  logic [2*SLICE_W-2:0] s2_vec;
  logic [FILL_W-1:0] s2_fill;
  logic s2_cross;
  logic m_valid;
  op_t m_op;
  logic [2*SLICE_W-2:0] m_vec;
  logic [FILL_W-1:0] m_fill;
  logic m_cross;

  // stage M, merge into the open chunk
  logic [SLICE_W-1:0] chunk_acc;
  logic [SLICE_W-1:0] merged;
  logic chunk_fresh;
  logic a_valid;
  // the slice fields are spent by the time an op reaches stage A
  /* verilator lint_off UNUSEDSIGNAL */
  op_t a_op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic a_chunk_valid;
  logic a_chunk_first;
  logic a_chunk_last;
  logic [SLICE_W-1:0] a_chunk;
  logic [CHUNK_BYTES_W-1:0] a_chunk_bytes;

  assign merged = chunk_acc | m_vec[SLICE_W-1:0];
  assign m_chunk_out = m_valid && (((m_op.kind == OP_SLICE) && m_cross) || m_op.flush);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d_valid <= 1'b0;
      f_valid <= 1'b0;
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      m_valid <= 1'b0;
      a_valid <= 1'b0;
      a_chunk_valid <= 1'b0;
      fill <= '0;
      chunk_fresh <= 1'b1;
    end else begin
      d_valid <= op_valid;
      f_valid <= d_valid;
      s1_valid <= f_valid;
      s2_valid <= s1_valid;
      m_valid <= s2_valid;
      a_valid <= m_valid;
      a_chunk_valid <= m_chunk_out;

      if (f_valid) begin
        if (f_op.kind == OP_SLICE) begin
          fill <= fill_sum[FILL_W-1:0];
        end else if (f_op.flush || f_op.kind == OP_JOB_END) begin
          fill <= '0;
        end
      end

      if (m_valid && m_op.kind == OP_JOB_END) begin
        chunk_fresh <= 1'b1;
      end else if (m_chunk_out) begin
        chunk_fresh <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    d_op <= op;

    f_op <= d_op;
    f_slice <= d_slice;

    s1_op <= f_op;
    s1_slice <= f_slice;
    s1_fill <= fill;
    s1_cross <= (f_op.kind == OP_SLICE) && fill_sum[FILL_W];

    s2_op <= s1_op;
    s2_vec <= (2 * SLICE_W - 1)'(s1_slice) << {s1_fill[FILL_W-1:4], 4'b0000};
    s2_fill <= s1_fill;
    s2_cross <= s1_cross;

    m_op <= s2_op;
    m_vec <= s2_vec << s2_fill[3:0];
    m_fill <= s2_fill;
    m_cross <= s2_cross;

    a_op <= m_op;
    a_chunk_first <= chunk_fresh;
    a_chunk_last <= m_op.flush;
    if (m_valid) begin
      if (m_op.kind == OP_SLICE) begin
        if (m_cross) begin
          a_chunk <= merged;
          a_chunk_bytes <= CHUNK_BYTES_W'(SLICE_BYTES);
        end
      end else if (m_op.flush) begin
        // a stream that ended on a chunk boundary still sends one zero byte as its last
        // chunk. Only a zero remainder is tested, and a trailing zero byte keeps it zero.
        a_chunk <= chunk_acc;
        a_chunk_bytes <= (m_fill == '0) ? CHUNK_BYTES_W'(1) :
            CHUNK_BYTES_W'(({1'b0, m_fill} + (FILL_W + 1)'(7)) >> 3);
      end
    end
  end

  // the accumulator is ORed into, so it starts from zero after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chunk_acc <= '0;
    end else if (m_valid) begin
      if (m_op.kind == OP_SLICE) begin
        chunk_acc <= m_cross ? {1'b0, m_vec[2*SLICE_W-2:SLICE_W]} : merged;
      end else if (m_op.flush || m_op.kind == OP_JOB_END) begin
        chunk_acc <= '0;
      end
    end
  end

  // stage A, TB CRC and payload byte count
  logic [SLICE_W-1:0] crc_data;
  logic crc_done;
  logic [23:0] crc24;
  logic [15:0] crc16;

  always_comb begin
    for (int i = 0; i < int'(SLICE_W); i++) begin
      crc_data[SLICE_W-1-i] = a_chunk[i];
    end
  end

  uln_crc #(
      .WIDTH (24),
      .POLY  (24'h864CFB),
      .DATA_W(SLICE_W)
  ) u_crc24 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(a_chunk_valid),
      .in_start(a_chunk_first),
      .in_last(a_chunk_last),
      .in_bytes(a_chunk_bytes),
      .in_data(crc_data),
      .out_valid(crc_done),
      .crc(crc24)
  );

  uln_crc #(
      .WIDTH (16),
      .POLY  (16'h1021),
      .DATA_W(SLICE_W)
  ) u_crc16 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(a_chunk_valid),
      .in_start(a_chunk_first),
      .in_last(a_chunk_last),
      .in_bytes(a_chunk_bytes),
      .in_data(crc_data),
      .out_valid(),
      .crc(crc16)
  );

  logic signed [PAYLOAD_W-1:0] payload_left;
  logic signed [PAYLOAD_W-1:0] payload_now;
  logic [CHUNK_BYTES_W-1:0] chunk_payload;

  always_comb begin
    payload_now = a_chunk_first ? $signed({1'b0, a_op.payload_bytes}) : payload_left;
    if (payload_now >= CHUNK_SIGNED) begin
      chunk_payload = CHUNK_BYTES_W'(SLICE_BYTES);
    end else if (payload_now > 0) begin
      chunk_payload = CHUNK_BYTES_W'(payload_now);
    end else begin
      chunk_payload = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (a_chunk_valid) begin
      payload_left <= payload_now - CHUNK_SIGNED;
    end
  end

  // stage P, beats and request groups
  logic p_valid;
  op_kind_e p_kind;
  logic [SLOT_W-1:0] p_slot;
  logic p_flush;
  logic p_report_en;
  logic [BLOCK_W-1:0] p_block;
  uln_report_t p_word;
  logic p_beat_credit;
  logic p_report_credit;
  logic p_chunk_valid;
  logic [SLICE_W-1:0] p_chunk;
  logic [CHUNK_BYTES_W-1:0] p_chunk_payload;
  logic signed [PAYLOAD_W-1:0] p_left;
  logic [PAYLOAD_BYTES_W-1:0] p_payload_bytes;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p_valid <= 1'b0;
      p_chunk_valid <= 1'b0;
    end else begin
      p_valid <= a_valid;
      p_chunk_valid <= a_chunk_valid && (chunk_payload != '0);
    end
  end

  always_ff @(posedge clk) begin
    p_kind <= a_op.kind;
    p_slot <= a_op.slot;
    p_flush <= a_op.flush;
    p_report_en <= a_op.report_en;
    p_block <= a_op.block;
    p_word <= '0;
    p_word.iterations <= a_op.status.iterations;
    p_word.syndrome_ok <= a_op.status.syndrome_ok;
    p_word.crc_ok <= a_op.status.crc_ok;
    p_word.retried <= a_op.status.retried;
    p_beat_credit <= a_op.beat_credit;
    p_report_credit <= a_op.report_credit;
    p_chunk <= a_chunk;
    p_chunk_payload <= chunk_payload;
    p_left <= payload_now;
    if (a_chunk_valid && a_chunk_first) begin
      p_payload_bytes <= a_op.payload_bytes;
    end
  end

  logic [AXI_DATA_W-1:0] beat_data;
  logic [BEAT_COUNT_W-1:0] beat_bytes;
  logic [1:0] beat_in_group;
  logic payload_done;
  logic [PAYLOAD_BYTES_W-1:0] group_offset;
  logic [GROUP_LEN_W-1:0] group_len;
  logic [BEAT_COUNT_W-1:0] beat_level;
  logic beat_full;
  logic beat_flush;
  logic chunk_ends_payload;
  logic group_start;
  logic b_beat_push;
  cb_beat_t b_beat;
  logic b_report_push;
  cb_report_t b_report;
  logic b_end;
  logic [SLOT_W-1:0] b_slot;
  logic [BLOCK_W-1:0] b_block;
  uln_report_t b_word;
  logic b_beat_credit;
  logic b_report_credit;
  logic b_valid;

  // stream bit 8 m + i goes to byte lane m, bit 7 - i
  logic [SLICE_W-1:0] chunk_lanes;

  always_comb begin
    for (int m = 0; m < int'(SLICE_BYTES); m++) begin
      for (int i = 0; i < 8; i++) begin
        chunk_lanes[m*8+7-i] = p_chunk[m*8+i];
      end
    end
  end

  assign beat_level = p_chunk_valid ? beat_bytes + BEAT_COUNT_W'(p_chunk_payload) : beat_bytes;
  assign beat_full = p_chunk_valid && (beat_level == BEAT_COUNT_W'(AXI_BYTES));
  assign beat_flush = p_valid && p_flush && (beat_level != '0);
  assign chunk_ends_payload = p_chunk_valid && (p_left <= CHUNK_SIGNED);
  assign group_start = p_chunk_valid && (beat_bytes == '0) && (beat_in_group == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_bytes <= '0;
      beat_in_group <= '0;
      payload_done <= 1'b0;
      b_valid <= 1'b0;
      b_beat_push <= 1'b0;
      b_report_push <= 1'b0;
    end else begin
      b_valid <= p_valid;
      b_beat_push <= 1'b0;
      b_report_push <= 1'b0;
      beat_bytes <= beat_level;
      if (chunk_ends_payload) begin
        payload_done <= 1'b1;
      end
      if (beat_full || beat_flush) begin
        b_beat_push <= 1'b1;
        beat_bytes <= '0;
        beat_in_group <= beat_in_group + 1'b1;
      end
      if (p_valid && p_kind == OP_BLOCK_END) begin
        b_report_push <= p_report_en;
      end
      if (p_valid && p_kind == OP_JOB_END) begin
        b_report_push <= 1'b1;
        b_beat_push <= 1'b1;
        beat_bytes <= '0;
        beat_in_group <= '0;
        payload_done <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < int'(CHUNKS_PER_BEAT); c++) begin
      if (p_chunk_valid && int'(beat_bytes) / int'(SLICE_BYTES) == c) begin
        beat_data[c*SLICE_W+:SLICE_W] <= chunk_lanes;
      end
    end
    if (group_start) begin
      group_offset <= p_payload_bytes - PAYLOAD_BYTES_W'(p_left);
      group_len <= (p_left >= GROUP_SIGNED) ? GROUP_LEN_W'(GROUP_BYTES) : GROUP_LEN_W'(p_left);
    end
  end

  // the beat register is read in stage B, after the last chunk of the beat went in
  logic b_group_first;
  logic b_group_last;
  logic [PAYLOAD_BYTES_W-1:0] b_group_offset;
  logic [GROUP_LEN_W-1:0] b_group_len;
  logic [BEAT_COUNT_W-1:0] b_bytes;

  always_ff @(posedge clk) begin
    b_end <= (p_kind == OP_JOB_END);
    b_slot <= p_slot;
    b_block <= p_block;
    b_word <= p_word;
    b_beat_credit <= p_beat_credit;
    b_report_credit <= p_report_credit;
    b_group_first <= (beat_in_group == '0);
    b_group_last <= (beat_in_group == 2'(GROUP_BEATS - 1)) || payload_done || chunk_ends_payload ||
        p_flush;
    b_bytes <= beat_level;
    if (group_start) begin
      b_group_offset <= p_payload_bytes - PAYLOAD_BYTES_W'(p_left);
      b_group_len <= (p_left >= GROUP_SIGNED) ? GROUP_LEN_W'(GROUP_BYTES) : GROUP_LEN_W'(p_left);
    end else begin
      b_group_offset <= group_offset;
      b_group_len <= group_len;
    end
  end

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
