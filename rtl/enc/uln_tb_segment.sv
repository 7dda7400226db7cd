module uln_tb_segment
  import uln_pkg::*;
  import uln_rm_pkg::*;
#(
    parameter int unsigned LANES = 384
) (
    input logic clk,
    input logic rst_n,

    input logic tok_valid,
    output logic tok_ready,
    input enc_token_t tok,

    // jobs whose payload read went out, in read order
    input logic read_valid,
    output logic read_ready,
    input logic [SLOT_W-1:0] read_slot,
    input logic read_crc24,

    input logic rsp_valid,
    output logic rsp_ready,
    input logic [AXI_DATA_W-1:0] rsp_data,
    input logic [BEAT_COUNT_W-1:0] rsp_count,
    input logic rsp_last,
    input logic rsp_error,

    input logic [MAX_JOB_SLOTS-1:0] kill,
    output logic error_valid,
    output logic [SLOT_W-1:0] error_slot,

    output logic load_valid,
    input logic load_ready,
    output logic [LANES-1:0] load_data,
    output logic load_last,
    output uln_blk_params_t load_params,
    output logic [SLOT_W-1:0] load_slot,

    output logic rm_valid,
    input logic rm_ready,
    output rm_entry_t rm_entry
);

  // queue levels stay open where the ready output bounds the queue, and the CRC16 finishes
  // with the CRC24
  /* verilator lint_off PINCONNECTEMPTY */

  localparam int unsigned STREAM_DEPTH = 2;
  localparam int unsigned READ_DEPTH = 4;
  localparam int unsigned POS_W = $clog2(2 * AXI_DATA_W);
  localparam int unsigned SHIFT_W = $clog2(CHUNK_BITS);
  localparam int unsigned HALF_W = AXI_DATA_W / 2;
  localparam int unsigned HALF_BYTES = HALF_W / 8;
  localparam int unsigned HALF_BYTES_W = $clog2(HALF_BYTES + 1);
  localparam int unsigned FILL_W = $clog2(LANES + 1);

  // jobs in read order
  logic job_valid;
  logic job_pop;
  logic [SLOT_W-1:0] job_slot;
  logic job_crc24;

  uln_fifo #(
      .WIDTH(SLOT_W + 1),
      .DEPTH(READ_DEPTH)
  ) u_reads (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(read_valid),
      .push_ready(read_ready),
      .push_data({read_slot, read_crc24}),
      .pop_valid(job_valid),
      .pop_ready(job_pop),
      .pop_data({job_slot, job_crc24}),
      .count()
  );

  // payload beats, TB CRC appended after the last one
  typedef enum logic [1:0] {
    BEAT_PASS,
    BEAT_CRC,
    BEAT_MERGE,
    BEAT_SPILL
  } beat_state_e;

  beat_state_e beat_state;
  logic beat_first;
  logic beat_take;
  logic tb_crc_done;
  logic [23:0] tb_crc24;
  logic [15:0] tb_crc16;
  logic [AXI_DATA_W-1:0] tail_data;
  logic [BEAT_COUNT_W-1:0] tail_bytes;
  logic [23:0] tail_crc;
  logic [AXI_DATA_W+23:0] tail_ext;
  logic tail_spill;
  logic stream_push;
  logic stream_room;
  logic stream_push_last;
  logic [AXI_DATA_W-1:0] stream_push_lanes;
  logic [AXI_DATA_W-1:0] stream_push_bits;

  logic crc_upper;

  assign rsp_ready   = (beat_state == BEAT_PASS) && !crc_upper && job_valid && stream_room;
  assign beat_take   = rsp_valid && rsp_ready;
  assign error_valid = beat_take && rsp_error;
  assign error_slot  = job_slot;

  // each beat enters the CRC as two halves, to keep the mask tables of uln_crc small
  logic crc_valid;
  logic crc_start;
  logic crc_last;
  logic [HALF_BYTES_W-1:0] crc_bytes;
  logic [HALF_W-1:0] crc_in;
  logic [HALF_W-1:0] upper_data;
  logic [HALF_BYTES_W-1:0] upper_bytes;
  logic upper_last;
  logic low_last;

  assign low_last  = rsp_last && (32'(rsp_count) <= 32'(HALF_BYTES));
  assign crc_valid = beat_take || crc_upper;
  assign crc_start = beat_take && beat_first;
  assign crc_last  = crc_upper ? upper_last : low_last;

  always_comb begin
    logic [HALF_W-1:0] half;
    if (crc_upper) begin
      half = upper_data;
      crc_bytes = upper_bytes;
    end else begin
      half = rsp_data[HALF_W-1:0];
      crc_bytes = low_last ? HALF_BYTES_W'(rsp_count) : HALF_BYTES_W'(HALF_BYTES);
    end
    for (int m = 0; m < int'(HALF_BYTES); m++) begin
      crc_in[8*(HALF_BYTES-1-m)+:8] = half[8*m+:8];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crc_upper <= 1'b0;
    end else begin
      crc_upper <= beat_take && !low_last;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take) begin
      upper_data <= rsp_data[AXI_DATA_W-1:HALF_W];
      upper_last <= rsp_last;
      upper_bytes <= rsp_last ? HALF_BYTES_W'(32'(rsp_count) - 32'(HALF_BYTES)) :
          HALF_BYTES_W'(HALF_BYTES);
    end
  end

  uln_crc #(
      .WIDTH (24),
      .POLY  (24'h864CFB),
      .DATA_W(HALF_W)
  ) u_tb_crc24 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(crc_valid),
      .in_start(crc_start),
      .in_last(crc_last),
      .in_bytes(crc_bytes),
      .in_data(crc_in),
      .out_valid(tb_crc_done),
      .crc(tb_crc24)
  );

  uln_crc #(
      .WIDTH (16),
      .POLY  (16'h1021),
      .DATA_W(HALF_W)
  ) u_tb_crc16 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(crc_valid),
      .in_start(crc_start),
      .in_last(crc_last),
      .in_bytes(crc_bytes),
      .in_data(crc_in),
      .out_valid(),
      .crc(tb_crc16)
  );

  // the CRC goes into the lanes after the last payload byte, most significant byte first
  always_comb begin
    logic [AXI_DATA_W+23:0] crc_lanes;
    crc_lanes  = (AXI_DATA_W + 24)'(tail_crc);
    tail_ext   = {24'b0, tail_data} | (crc_lanes << {tail_bytes, 3'b000});
    tail_spill = (32'(tail_bytes) + (job_crc24 ? 32'd3 : 32'd2)) > 32'(AXI_BYTES);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_state <= BEAT_PASS;
      beat_first <= 1'b1;
    end else begin
      unique case (beat_state)
        BEAT_PASS: begin
          if (beat_take) begin
            beat_first <= rsp_last;
            if (rsp_last) begin
              beat_state <= BEAT_CRC;
            end
          end
        end
        BEAT_CRC: if (tb_crc_done) beat_state <= BEAT_MERGE;
        BEAT_MERGE: begin
          if (stream_room) begin
            beat_state <= tail_spill ? BEAT_SPILL : BEAT_PASS;
          end
        end
        BEAT_SPILL: if (stream_room) beat_state <= BEAT_PASS;
        default: beat_state <= BEAT_PASS;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take && rsp_last) begin
      tail_bytes <= rsp_count;
      for (int m = 0; m < int'(AXI_BYTES); m++) begin
        tail_data[8*m+:8] <= (m < int'(rsp_count)) ? rsp_data[8*m+:8] : 8'h00;
      end
    end
    if (beat_state == BEAT_CRC && tb_crc_done) begin
      tail_crc <= job_crc24 ? {tb_crc24[7:0], tb_crc24[15:8], tb_crc24[23:16]} :
          {8'h00, tb_crc16[7:0], tb_crc16[15:8]};
    end
  end

  assign job_pop = stream_room && ((beat_state == BEAT_SPILL) ||
      (beat_state == BEAT_MERGE && !tail_spill));

  always_comb begin
    stream_push = 1'b0;
    stream_push_last = 1'b0;
    stream_push_lanes = rsp_data;
    unique case (beat_state)
      BEAT_PASS: stream_push = beat_take && !rsp_last;
      BEAT_MERGE: begin
        stream_push = stream_room;
        stream_push_last = !tail_spill;
        stream_push_lanes = tail_ext[AXI_DATA_W-1:0];
      end
      BEAT_SPILL: begin
        stream_push = stream_room;
        stream_push_last = 1'b1;
        stream_push_lanes = AXI_DATA_W'(tail_ext[AXI_DATA_W+:24]);
      end
      default:   ;
    endcase
    // stream bit 8 m + i is bit 7 - i of byte lane m
    for (int m = 0; m < int'(AXI_BYTES); m++) begin
      for (int i = 0; i < 8; i++) begin
        stream_push_bits[8*m+i] = stream_push_lanes[8*m+7-i];
      end
    end
  end

  logic stream_valid;
  logic stream_pop;
  logic stream_last;
  logic [AXI_DATA_W-1:0] stream_bits;

  uln_fifo #(
      .WIDTH(AXI_DATA_W + 1),
      .DEPTH(STREAM_DEPTH)
  ) u_stream (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(stream_push),
      .push_ready(stream_room),
      .push_data({stream_push_last, stream_push_bits}),
      .pop_valid(stream_valid),
      .pop_ready(stream_pop),
      .pop_data({stream_last, stream_bits}),
      .count()
  );

  // two-beat window over the TB stream
  logic [1:0] win_valid;
  logic [1:0] win_last;
  logic [AXI_DATA_W-1:0] win_data[2];
  logic win_pop;
  logic [POS_W-1:0] pos;

  assign stream_pop = stream_valid && (win_pop || !win_valid[0] || !win_valid[1]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_valid <= '0;
      win_last  <= '0;
    end else if (win_pop) begin
      if (win_valid[1]) begin
        win_valid <= {stream_valid, 1'b1};
        win_last  <= {stream_last, win_last[1]};
      end else begin
        win_valid <= {1'b0, stream_valid};
        win_last  <= {1'b0, stream_last};
      end
    end else if (!win_valid[0]) begin
      win_valid[0] <= stream_valid;
      win_last[0]  <= stream_last;
    end else if (!win_valid[1]) begin
      win_valid[1] <= stream_valid;
      win_last[1]  <= stream_last;
    end
  end

  always_ff @(posedge clk) begin
    if (win_pop) begin
      if (win_valid[1]) begin
        win_data[0] <= win_data[1];
        win_data[1] <= stream_bits;
      end else begin
        win_data[0] <= stream_bits;
      end
    end else if (!win_valid[0]) begin
      win_data[0] <= stream_bits;
    end else if (!win_valid[1]) begin
      win_data[1] <= stream_bits;
    end
  end

  // chunk builder
  typedef enum logic [2:0] {
    B_IDLE,
    B_INFO,
    B_CRC,
    B_FILL,
    B_FLUSH
  } build_state_e;

  typedef struct packed {
    logic first;
    logic [CHUNK_LEN_W-1:0] len;
    logic [SLOT_W-1:0] slot;
    uln_blk_params_t params;
    logic [CHUNK_BITS-1:0] bits;
  } chunk_t;

  build_state_e build_state;
  uln_blk_params_t blk_params;
  logic [SLOT_W-1:0] blk_slot;
  logic blk_cb_crc;
  logic [K_W-1:0] info_left;
  logic [K_W-1:0] block_left;
  logic blk_first;
  logic tail_seen;

  logic chunk_valid;
  logic chunk_ready;
  chunk_t chunk;
  logic out_free;

  logic [CHUNK_LEN_W-1:0] take_bits;
  logic [CHUNK_LEN_W-1:0] chunk_len;
  logic info_last;
  logic window_ok;
  logic [2*AXI_DATA_W-1:0] window;
  logic [CHUNK_BITS-1:0] extract;
  logic [CHUNK_BITS-1:0] take_mask;
  logic info_step;
  logic [POS_W-1:0] pos_next;

  logic tok_skip;
  logic tok_take;

  logic cb_crc_done;
  logic [23:0] cb_crc;
  logic cb_crc_have;
  logic [23:0] cb_crc_held;
  logic [23:0] cb_crc_first;
  logic [CHUNK_BITS-1:0] hold_bits;
  logic [CHUNK_LEN_W-1:0] hold_len;
  logic [CHUNK_BITS-1:0] spill_bits;
  logic [CHUNK_BITS+23:0] crc_ext;

  assign out_free = !chunk_valid || chunk_ready;
  assign tok_skip = !tok.job_end && (!tok.read || kill[tok.slot]);
  assign tok_ready = (build_state == B_IDLE) && (tok_skip || rm_ready);
  assign tok_take = tok_valid && tok_ready;
  assign rm_valid = (build_state == B_IDLE) && tok_valid && !tok_skip;
  assign rm_entry.job_end = tok.job_end;
  assign rm_entry.slot = tok.slot;
  assign rm_entry.end_status = tok.end_status;
  assign rm_entry.params = tok.params;

  always_comb begin
    take_bits = (info_left < K_W'(CHUNK_BITS)) ? CHUNK_LEN_W'(info_left) : CHUNK_LEN_W'(CHUNK_BITS);
    chunk_len = (block_left < K_W'(CHUNK_BITS)) ? CHUNK_LEN_W'(block_left) :
        CHUNK_LEN_W'(CHUNK_BITS);
    info_last = (info_left <= K_W'(CHUNK_BITS));
    window_ok = win_valid[0] && ((32'(pos) + 32'(take_bits) <= 32'(AXI_DATA_W)) || win_valid[1] ||
        win_last[0]);
    // past the job's last beat the stream reads as zero
    window = {(win_valid[1] && !win_last[0]) ? win_data[1] : '0, win_data[0]};
    extract = window[pos+:CHUNK_BITS];
    take_mask = (take_bits == CHUNK_LEN_W'(CHUNK_BITS)) ? '1 : ~({CHUNK_BITS{1'b1}} << take_bits);
    info_step = (build_state == B_INFO) && window_ok && (info_last && blk_cb_crc ? !cb_crc_have :
        out_free);
    pos_next = pos + POS_W'(take_bits);
    cb_crc_first = {<<{cb_crc_held}};
    crc_ext = {24'b0, hold_bits} | ((CHUNK_BITS + 24)'(cb_crc_first) << hold_len);
  end

  assign win_pop = win_valid[0] && (((build_state == B_INFO) && info_step &&
      (32'(pos_next) >= 32'(AXI_DATA_W))) || (build_state == B_FLUSH));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      build_state <= B_IDLE;
      pos <= '0;
      tail_seen <= 1'b0;
      cb_crc_have <= 1'b0;
    end else begin
      if (win_pop && win_last[0]) begin
        tail_seen <= 1'b1;
      end
      if (cb_crc_done) begin
        cb_crc_have <= 1'b1;
      end

      unique case (build_state)
        B_IDLE: begin
          if (tok_take && tok.job_end) begin
            pos <= '0;
            if (tok.read && !tail_seen) begin
              build_state <= B_FLUSH;
            end else begin
              tail_seen <= 1'b0;
            end
          end else if (tok_take && !tok_skip) begin
            build_state <= B_INFO;
          end
        end

        B_INFO: begin
          if (info_step) begin
            pos <= (32'(pos_next) >= 32'(AXI_DATA_W)) ? pos_next - POS_W'(AXI_DATA_W) : pos_next;
            if (info_last) begin
              if (blk_cb_crc) begin
                build_state <= B_CRC;
              end else begin
                build_state <= (block_left > K_W'(CHUNK_BITS)) ? B_FILL : B_IDLE;
              end
            end
          end
        end

        B_CRC: begin
          if (cb_crc_have && out_free) begin
            cb_crc_have <= 1'b0;
            build_state <= (block_left > K_W'(CHUNK_BITS)) ? B_FILL : B_IDLE;
          end
        end

        B_FILL: begin
          if (out_free && block_left <= K_W'(CHUNK_BITS)) begin
            build_state <= B_IDLE;
          end
        end

        B_FLUSH: begin
          if (win_pop && win_last[0]) begin
            tail_seen   <= 1'b0;
            build_state <= B_IDLE;
          end
        end

        default: build_state <= B_IDLE;
      endcase
    end
  end

  // block counters
  always_ff @(posedge clk) begin
    if (tok_take && !tok.job_end && !tok_skip) begin
      blk_params <= tok.params;
      blk_slot   <= tok.slot;
      blk_cb_crc <= !tok.params.tb_crc_in_block;
      info_left  <= tok.params.tb_crc_in_block ? tok.params.k_prime : tok.params.k_prime - K_W'(24);
      block_left <= tok.params.k;
      blk_first  <= 1'b1;
    end else begin
      if (info_step) begin
        info_left <= info_left - K_W'(take_bits);
      end
      if ((info_step && !(info_last && blk_cb_crc)) ||
          (build_state == B_CRC && cb_crc_have && out_free) ||
          (build_state == B_FILL && out_free)) begin
        block_left <= block_left - K_W'(chunk_len);
        blk_first  <= 1'b0;
      end
    end
    if (info_step && info_last) begin
      hold_bits <= extract & take_mask;
      hold_len  <= take_bits;
    end
    if (cb_crc_done) begin
      cb_crc_held <= cb_crc;
    end
    if (build_state == B_CRC && cb_crc_have && out_free) begin
      spill_bits <= CHUNK_BITS'(crc_ext[CHUNK_BITS+:24]);
    end else if (build_state == B_FILL && out_free) begin
      spill_bits <= '0;
    end else if (tok_take) begin
      spill_bits <= '0;
    end
  end

  // chunk register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chunk_valid <= 1'b0;
    end else if (out_free) begin
      chunk_valid <= (info_step && !(info_last && blk_cb_crc)) ||
          (build_state == B_CRC && cb_crc_have) || (build_state == B_FILL);
    end
  end

  always_ff @(posedge clk) begin
    if (out_free) begin
      chunk.first  <= blk_first;
      chunk.len    <= chunk_len;
      chunk.slot   <= blk_slot;
      chunk.params <= blk_params;
      if (build_state == B_CRC) begin
        chunk.bits <= crc_ext[CHUNK_BITS-1:0];
      end else if (build_state == B_FILL) begin
        chunk.bits <= spill_bits;
      end else begin
        chunk.bits <= extract & take_mask;
      end
    end
  end

  // CB CRC over the chunks shifted so that the block's info bits end on a chunk boundary.
  // The zeros shifted in ahead of the first chunk leave the zero register unchanged.
  logic crc_feed_valid;
  logic crc_feed_first;
  logic crc_feed_last;
  logic [CHUNK_BITS-1:0] crc_cur;
  logic [CHUNK_BITS-1:0] crc_prev;
  logic [SHIFT_W-1:0] crc_pad;
  logic [CHUNK_BITS-1:0] crc_aligned;
  logic [CHUNK_BITS-1:0] crc_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crc_feed_valid <= 1'b0;
    end else begin
      crc_feed_valid <= info_step && blk_cb_crc;
    end
  end

  always_ff @(posedge clk) begin
    if (tok_take && !tok.job_end) begin
      crc_pad <= SHIFT_W'(-(tok.params.k_prime - K_W'(24)));
    end
    if (info_step) begin
      crc_cur <= extract & take_mask;
      crc_prev <= blk_first ? '0 : crc_cur;
      crc_feed_first <= blk_first;
      crc_feed_last <= info_last;
    end
  end

  always_comb begin
    crc_aligned = CHUNK_BITS'(({crc_cur, crc_prev} << crc_pad) >> CHUNK_BITS);
    crc_word = {<<{crc_aligned}};
  end

  uln_crc #(
      .WIDTH (24),
      .POLY  (24'h800063),
      .DATA_W(CHUNK_BITS)
  ) u_cb_crc (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(crc_feed_valid),
      .in_start(crc_feed_first),
      .in_last(crc_feed_last),
      .in_bytes(4'(CHUNK_BITS / 8)),
      .in_data(crc_word),
      .out_valid(cb_crc_done),
      .crc(cb_crc)
  );

  // pieces of at most Zc bits, so a piece completes at most one column
  logic piece_valid;
  logic piece_ready;
  chunk_t piece;
  logic [CHUNK_LEN_W-1:0] piece_off;
  logic [CHUNK_LEN_W-1:0] piece_rest;
  logic [CHUNK_LEN_W-1:0] piece_len;
  logic piece_end;
  logic piece_free;

  assign piece_rest = chunk.len - piece_off;
  assign piece_len = (32'(piece_rest) > 32'(chunk.params.zc)) ? CHUNK_LEN_W'(chunk.params.zc) :
      piece_rest;
  assign piece_end = (piece_len == piece_rest);
  assign piece_free = !piece_valid || piece_ready;
  assign chunk_ready = piece_free && piece_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      piece_valid <= 1'b0;
      piece_off   <= '0;
    end else if (piece_free) begin
      piece_valid <= chunk_valid;
      if (chunk_valid) begin
        piece_off <= piece_end ? '0 : piece_off + piece_len;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (piece_free && chunk_valid) begin
      piece.first <= chunk.first && (piece_off == '0);
      piece.len <= piece_len;
      piece.slot <= chunk.slot;
      piece.params <= chunk.params;
      piece.bits <= (chunk.bits >> piece_off) &
          ((piece_len == CHUNK_LEN_W'(CHUNK_BITS)) ? '1 : ~({CHUNK_BITS{1'b1}} << piece_len));
    end
  end

  // column assembly
  logic [LANES-1:0] col_acc;
  logic [FILL_W-1:0] fill;
  logic [FILL_W-1:0] room;
  logic [FILL_W-1:0] fill_now;
  logic [FILL_W-1:0] room_now;
  logic [LANES-1:0] col_acc_now;
  logic [LANES-1:0] lane_mask;
  logic [LANES-1:0] lane_mask_now;
  logic [COL_W-1:0] col_index;
  logic [COL_W-1:0] col_count;
  logic [LANES-1:0] placed;
  logic completes;
  logic load_free;

  assign load_free   = !load_valid || load_ready;
  assign piece_ready = load_free;

  always_comb begin
    fill_now = piece.first ? '0 : fill;
    room_now = piece.first ? FILL_W'(piece.params.zc) : room;
    col_acc_now = piece.first ? '0 : col_acc;
    for (int lane = 0; lane < int'(LANES); lane++) begin
      lane_mask_now[lane] = piece.first ? (lane < int'(piece.params.zc)) : lane_mask[lane];
    end
    placed = LANES'(piece.bits) << fill_now;
    completes = (32'(piece.len) >= 32'(room_now));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_valid <= 1'b0;
      fill <= '0;
      room <= '0;
      col_acc <= '0;
      col_index <= '0;
    end else begin
      if (load_ready) begin
        load_valid <= 1'b0;
      end
      if (piece_valid && load_free) begin
        if (completes) begin
          load_valid <= 1'b1;
          col_acc <= LANES'(piece.bits >> room_now);
          fill <= FILL_W'(piece.len) - room_now;
          room <= FILL_W'(piece.params.zc) - (FILL_W'(piece.len) - room_now);
          col_index <= piece.first ? COL_W'(1) : col_index + 1'b1;
        end else begin
          col_acc <= col_acc_now | placed;
          fill <= fill_now + FILL_W'(piece.len);
          room <= room_now - FILL_W'(piece.len);
          if (piece.first) begin
            col_index <= '0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (piece_valid && load_free) begin
      lane_mask <= lane_mask_now;
      if (piece.first) begin
        col_count <= piece.params.bg2 ? COL_W'(BG2_INFO_COLS) : COL_W'(BG1_INFO_COLS);
      end
      if (completes) begin
        load_data   <= (col_acc_now | placed) & lane_mask_now;
        load_last   <= piece.first ? 1'b0 : (col_index + 1'b1 == col_count);
        load_params <= piece.params;
        load_slot   <= piece.slot;
      end
    end
  end

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
