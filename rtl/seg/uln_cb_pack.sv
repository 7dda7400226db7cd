module uln_cb_pack
  import uln_pkg::*;
  import uln_cb_pkg::*;
#(
    parameter int unsigned LANES = 384,
    parameter int unsigned SLICE_W = 256,
    parameter type op_t = logic
) (
    input logic clk,
    input logic rst_n,
    input logic op_valid,
    input op_t op,
    input logic [LANES-1:0] rd_data,
    output logic b_valid,
    output logic b_end,
    output logic [SLOT_W-1:0] b_slot,
    output logic [BLOCK_W-1:0] b_block,
    output uln_report_t b_word,
    output logic b_beat_credit,
    output logic b_report_credit,
    output logic b_beat_push,
    output logic b_report_push,
    output logic b_group_first,
    output logic b_group_last,
    output logic [PAYLOAD_BYTES_W-1:0] b_group_offset,
    output logic [GROUP_LEN_W-1:0] b_group_len,
    output logic [BEAT_COUNT_W-1:0] b_bytes,
    output logic [AXI_DATA_W-1:0] beat_data,
    output logic crc_done,
    output logic [23:0] crc24,
    output logic [15:0] crc16
);

  localparam int unsigned SLICE_BYTES = SLICE_W / 8;
  localparam int unsigned SLICE_SHIFT = $clog2(SLICE_BYTES);
  localparam int unsigned CHUNKS_PER_BEAT = AXI_DATA_W / SLICE_W;
  localparam int unsigned SLICES = (LANES + SLICE_W - 1) / SLICE_W;
  localparam int unsigned BITS_W = $clog2(SLICE_W + 1);
  localparam int unsigned CHUNK_BYTES_W = $clog2(SLICE_BYTES + 1);
  localparam int unsigned FILL_W = $clog2(SLICE_W);
  localparam int unsigned PAYLOAD_W = PAYLOAD_BYTES_W + 1;
  localparam logic signed [PAYLOAD_W-1:0] CHUNK_SIGNED = PAYLOAD_W'(SLICE_BYTES);
  localparam logic signed [PAYLOAD_W-1:0] GROUP_SIGNED = PAYLOAD_W'(GROUP_BYTES);

  // the chunk index of a beat is taken from the upper bits of its byte count
  if (SLICE_W != 8 * (1 << SLICE_SHIFT) || SLICE_SHIFT >= BEAT_COUNT_W) begin : g_slice_check
    $error("SLICE_W must be 8 times a power of two below %0d bytes", 1 << BEAT_COUNT_W);
  end

  // stage D, slice out of the returned column
  logic d_valid;
  op_t d_op;
  logic [SLICES*SLICE_W-1:0] column;
  logic [SLICE_W-1:0] d_slice;

  always_comb begin
    logic [SLICE_W-1:0] mask;
    column = (SLICES * SLICE_W)'(rd_data);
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

  // both checkers run in step, so the CRC16 valid is the same as crc_done
  /* verilator lint_off PINCONNECTEMPTY */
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
  /* verilator lint_on PINCONNECTEMPTY */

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

  logic [BEAT_COUNT_W-1:0] beat_bytes;
  logic [BEAT_COUNT_W-SLICE_SHIFT-1:0] beat_chunk;
  logic [1:0] beat_in_group;
  logic payload_done;
  logic [PAYLOAD_BYTES_W-1:0] group_offset;
  logic [GROUP_LEN_W-1:0] group_len;
  logic [BEAT_COUNT_W-1:0] beat_level;
  logic beat_full;
  logic beat_flush;
  logic chunk_ends_payload;
  logic group_start;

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
  assign beat_chunk = beat_bytes[BEAT_COUNT_W-1:SLICE_SHIFT];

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
      if (p_chunk_valid && int'(beat_chunk) == c) begin
        beat_data[c*SLICE_W+:SLICE_W] <= chunk_lanes;
      end
    end
    if (group_start) begin
      group_offset <= p_payload_bytes - PAYLOAD_BYTES_W'(p_left);
      group_len <= (p_left >= GROUP_SIGNED) ? GROUP_LEN_W'(GROUP_BYTES) : GROUP_LEN_W'(p_left);
    end
  end

  // the beat register is read in stage B, after the last chunk of the beat went in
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

endmodule
