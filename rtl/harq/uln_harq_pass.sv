module uln_harq_pass
  import uln_pkg::*;
  import uln_harq_pkg::*;
#(
    parameter int unsigned LANES = 384
) (
    input logic clk,
    input logic rst_n,

    // next block and the input path's report for it
    input logic block_valid,
    output logic block_take,
    input harq_pass_t block,
    input logic loaded_valid,
    input harq_loaded_t loaded,

    // read requests issued for a combining block
    input logic count_valid,
    output logic count_take,
    input logic [COL_W-1:0] count,

    // completion towards the sequencer
    output logic done_valid,
    output logic done_core,
    output logic done_bank,
    output logic [COL_W-1:0] done_top_col,
    output logic [MAX_COLS-1:0] done_written,

    uln_chan_fill_if.path bank,

    // stored soft bytes, one request per column
    input logic rsp_valid,
    output logic rsp_ready,
    input logic [AXI_DATA_W-1:0] rsp_data,
    input logic rsp_last,
    input logic rsp_error,

    uln_dma_wr_if.client harq_wr,

    input logic [MAX_JOB_SLOTS-1:0] kill
);

  localparam int unsigned GROUPS = (LANES + AXI_BYTES - 1) / AXI_BYTES;
  localparam int unsigned GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned BEAT_SHIFT = $clog2(AXI_BYTES);
  localparam logic signed [SOFT_W-1:0] SOFT_POS_MAX = SOFT_W'(SOFT_MAX);

  localparam int unsigned ENTRIES = WRITE_ENTRIES;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned ENTRY_COUNT_W = $clog2(ENTRIES + 4);

  localparam int unsigned COLUMN_BITS = LANES * SOFT_W;

  typedef logic [LANES-1:0][SOFT_W-1:0] column_t;

  typedef enum logic [1:0] {
    PASS_IDLE,
    PASS_RUN,
    PASS_FINISH,
    PASS_DRAIN
  } pass_state_e;

  pass_state_e state;
  logic [SLOT_W-1:0] ctx_slot;
  logic ctx_core;
  logic ctx_bank;
  logic ctx_harq;
  logic ctx_first;
  logic [ZC_W-1:0] ctx_zc;
  logic [HARQ_FMT_W-1:0] ctx_format;
  logic [LANE_COUNT_W-1:0] ctx_column_bytes;
  logic combining;
  logic [COL_W-1:0] in_top;
  logic [MAX_COLS-1:0] in_written;

  // column walk
  logic [COL_W-1:0] col;
  logic signed [POS_W-1:0] remaining;
  logic signed [POS_W-1:0] filler_lo;
  logic signed [POS_W-1:0] filler_hi;
  logic [AXI_ADDR_W-1:0] col_addr;
  logic last_column;
  logic [LANE_COUNT_W-1:0] col_lanes;
  logic [LANE_COUNT_W-1:0] lo_lane;
  logic [LANE_COUNT_W-1:0] hi_lane;

  // stored bytes of the column being gathered
  column_t held;
  logic [GROUP_W-1:0] beat_index;
  logic held_full;
  logic rsp_take;
  logic held_complete;
  logic own_data;
  logic [COL_W-1:0] columns_read;
  logic error_seen;

  // expansion stage, with the bank read
  logic stop;
  logic credit_ok;
  logic issue;
  logic s1_valid;
  logic [COL_W-1:0] s1_col;
  logic s1_written;
  logic s1_first;
  logic [LANES-1:0] s1_lane_valid;
  logic [LANES-1:0] s1_filler;
  logic [LANE_COUNT_W-1:0] s1_lanes;
  logic [AXI_ADDR_W-1:0] s1_addr;
  logic [SLOT_W-1:0] s1_slot;
  logic [COLUMN_BITS-1:0] held_bits;
  column_t stored_code;
  column_t stored_value;

  // combine stage
  logic s2_valid;
  logic [COL_W-1:0] s2_col;
  logic s2_written;
  logic [LANES-1:0] s2_lane_valid;
  logic [LANES-1:0] s2_filler;
  logic [LANE_COUNT_W-1:0] s2_lanes;
  logic [LANE_COUNT_W-1:0] s2_bytes;
  logic [AXI_ADDR_W-1:0] s2_addr;
  logic [SLOT_W-1:0] s2_slot;
  column_t combine_h;
  column_t combine_x;
  column_t combine_sum;
  column_t combined;
  logic history_hit;
  logic [COL_W-1:0] history_top;
  logic [MAX_COLS-1:0] combined_cols;
  logic [GROUP_W-1:0] s2_last_beat;

  // bank write and compression stage
  logic s3_valid;
  logic [COL_W-1:0] s3_col;
  logic [LANES-1:0] s3_filler;
  column_t s3_sum;
  logic [LANE_COUNT_W-1:0] s3_lanes;
  logic [LANE_COUNT_W-1:0] s3_bytes;
  logic [AXI_ADDR_W-1:0] s3_addr;
  logic [SLOT_W-1:0] s3_slot;
  logic [GROUP_W-1:0] s3_last_beat;
  logic [BEAT_COUNT_W-1:0] s3_tail;
  column_t compressed;
  logic [COLUMN_BITS-1:0] packed_column;

  // write-back entries, each a packed column in the stored format
  column_t entry_data[ENTRIES];
  logic [AXI_ADDR_W-1:0] entry_addr[ENTRIES];
  logic [LANE_COUNT_W-1:0] entry_bytes[ENTRIES];
  logic [SLOT_W-1:0] entry_slot[ENTRIES];
  logic [GROUP_W-1:0] entry_last_beat[ENTRIES];
  logic [BEAT_COUNT_W-1:0] entry_tail[ENTRIES];
  // verilator lint_off UNUSEDSIGNAL
  // read only by the bound checkers, which judge each write-back lane by its format
  logic [HARQ_FMT_W-1:0] entry_format[ENTRIES];
  logic [LANE_COUNT_W-1:0] entry_lanes[ENTRIES];
  // verilator lint_on UNUSEDSIGNAL
  logic [ENTRIES-1:0] entry_valid;
  logic [ENTRIES-1:0] entry_requested;
  logic [ENTRIES-1:0] entry_dropped;
  logic [ENTRY_COUNT_W-1:0] entry_count;
  logic [ENTRY_W-1:0] write_ptr;
  logic [ENTRY_W-1:0] request_ptr;
  logic [ENTRY_W-1:0] data_ptr;
  logic [GROUP_W-1:0] data_beat;
  logic entry_free;
  logic request_open;
  logic request_shown;
  logic request_drop;

  assign combining   = ctx_harq && !ctx_first;
  assign block_take  = (state == PASS_IDLE) && block_valid && loaded_valid;

  // lanes of the column inside the circular buffer and inside the filler range
  assign last_column = (remaining <= POS_W'(ctx_zc));
  assign col_lanes   = last_column ? LANE_COUNT_W'(remaining) : LANE_COUNT_W'(ctx_zc);

  function automatic logic [LANE_COUNT_W-1:0] clamp_lane(input logic signed [POS_W-1:0] offset);
    if (offset < 0) begin
      return '0;
    end
    if (offset > POS_W'(LANES)) begin
      return LANE_COUNT_W'(LANES);
    end
    return LANE_COUNT_W'(offset);
  endfunction

  assign lo_lane = clamp_lane(filler_lo);
  assign hi_lane = clamp_lane(filler_hi);

  // gather
  assign rsp_take = rsp_valid && rsp_ready;
  assign held_complete = rsp_take && rsp_last && !rsp_error;

  // read data belongs to this block until its request count is known and reached, because the
  // count of a block is queued before any request of a later block is issued
  assign own_data = combining && (!count_valid || (columns_read != count));

  always_comb begin
    rsp_ready = 1'b0;
    if (state == PASS_RUN) begin
      rsp_ready = own_data && !held_full;
    end else if (state == PASS_DRAIN) begin
      rsp_ready = own_data;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_take) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (beat_index == GROUP_W'(lane / AXI_BYTES)) begin
          held[lane] <= rsp_data[SOFT_W*(lane%AXI_BYTES)+:SOFT_W];
        end
      end
    end
  end

  // issue a column when its stored bytes are in and a write-back entry is free
  // an error response stops the pass at once, since the kill it causes arrives some cycles later
  assign stop = kill[ctx_slot] || error_seen;
  assign entry_free = entry_valid[data_ptr] && (entry_dropped[data_ptr] ||
      (harq_wr.dat_valid && harq_wr.dat_ready && harq_wr.dat_last));
  assign credit_ok = (entry_count + ENTRY_COUNT_W'(s1_valid) + ENTRY_COUNT_W'(s2_valid) +
                      ENTRY_COUNT_W'(s3_valid) - ENTRY_COUNT_W'(entry_free)) <
      ENTRY_COUNT_W'(ENTRIES);
  assign issue = (state == PASS_RUN) && !stop && credit_ok &&
      (ctx_first || held_full || held_complete);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= PASS_IDLE;
      held_full <= 1'b0;
      beat_index <= '0;
      columns_read <= '0;
      error_seen <= 1'b0;
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      done_valid <= 1'b0;
    end else begin
      done_valid <= 1'b0;
      s1_valid   <= issue;
      s2_valid   <= s1_valid;
      s3_valid   <= s2_valid;

      if (rsp_take) begin
        beat_index <= rsp_last ? '0 : beat_index + 1'b1;
        if (rsp_last) begin
          columns_read <= columns_read + 1'b1;
        end
        if (rsp_error) begin
          error_seen <= 1'b1;
        end
      end
      if (issue) begin
        held_full <= 1'b0;
      end else if (held_complete) begin
        held_full <= 1'b1;
      end

      case (state)
        PASS_IDLE: begin
          if (block_take) begin
            beat_index <= '0;
            columns_read <= '0;
            error_seen <= 1'b0;
            held_full <= 1'b0;
            if (block.info.harq) begin
              state <= PASS_RUN;
            end else begin
              done_valid <= 1'b1;
            end
          end
        end
        PASS_RUN: begin
          if (stop || (issue && last_column)) begin
            state <= PASS_FINISH;
          end
        end
        PASS_FINISH: begin
          if (!s1_valid && !s2_valid && !s3_valid) begin
            done_valid <= 1'b1;
            state <= combining ? PASS_DRAIN : PASS_IDLE;
          end
        end
        PASS_DRAIN: begin
          if (count_valid && (columns_read == count)) begin
            state <= PASS_IDLE;
          end
        end
        default: state <= PASS_IDLE;
      endcase
    end
  end

  assign count_take = (state == PASS_DRAIN) && count_valid && (columns_read == count);

  // block context and column walk
  always_ff @(posedge clk) begin
    if (block_take) begin
      ctx_slot <= block.info.slot;
      ctx_core <= block.info.core;
      ctx_bank <= block.info.bank;
      ctx_harq <= block.info.harq;
      ctx_first <= block.info.first;
      ctx_zc <= block.info.zc;
      ctx_format <= block.info.format;
      ctx_column_bytes <= harq_column_bytes(block.info.format, LANE_COUNT_W'(block.info.zc));
      in_top <= loaded.top_col;
      in_written <= loaded.written;
      col <= COL_W'(2);
      remaining <= POS_W'(block.info.ncb);
      filler_lo <= POS_W'(block.info.k_prime) - POS_W'({block.info.zc, 1'b0});
      filler_hi <= POS_W'(block.info.k) - POS_W'({block.info.zc, 1'b0});
      col_addr <= block.region;
    end else if (issue) begin
      col <= col + 1'b1;
      remaining <= remaining - POS_W'(ctx_zc);
      filler_lo <= filler_lo - POS_W'(ctx_zc);
      filler_hi <= filler_hi - POS_W'(ctx_zc);
      col_addr <= col_addr + AXI_ADDR_W'(ctx_column_bytes);
    end
  end

  // lane masks go with the bank read
  always_ff @(posedge clk) begin
    if (issue) begin
      s1_col <= col;
      s1_written <= in_written[col];
      s1_first <= ctx_first;
      s1_lanes <= col_lanes;
      s1_addr <= col_addr;
      s1_slot <= ctx_slot;
      for (int lane = 0; lane < LANES; lane++) begin
        s1_lane_valid[lane] <= (LANE_COUNT_W'(lane) < col_lanes);
        s1_filler[lane] <= (LANE_COUNT_W'(lane) >= lo_lane) && (LANE_COUNT_W'(lane) < hi_lane);
      end
    end
  end

  // the bank is read one cycle after issue, so its data meets the expanded stored values
  assign bank.core = ctx_core;
  assign bank.rd_en = s1_valid;
  assign bank.rd_bank = ctx_bank;
  assign bank.rd_col = s1_col;

  // unpack lane k from bits W k of the gathered column, then expand
  assign held_bits = held;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      case (ctx_format)
        HARQ_FMT_6BIT: stored_code[lane] = SOFT_W'(held_bits[6*lane+:6]);
        HARQ_FMT_4BIT: stored_code[lane] = SOFT_W'(held_bits[4*lane+:4]);
        default: stored_code[lane] = held[lane];
      endcase
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_expand
    uln_harq_expand u_expand (
        .format(ctx_format),
        .code  (stored_code[lane]),
        .value (stored_value[lane])
    );
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_col <= s1_col;
      s2_written <= s1_written;
      s2_lane_valid <= s1_lane_valid;
      s2_filler <= s1_filler;
      s2_lanes <= s1_lanes;
      s2_bytes <= harq_column_bytes(ctx_format, s1_lanes);
      s2_addr <= s1_addr;
      s2_slot <= s1_slot;
      combine_h <= s1_first ? '0 : stored_value;
    end
  end

  // saturating combine, filler stored as the largest positive value
  always_comb begin
    history_hit = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      combine_x[lane]   = s2_written ? bank.rd_data[lane] : '0;
      combine_sum[lane] = sat_add_soft(combine_h[lane], combine_x[lane]);
      if (!s2_lane_valid[lane]) begin
        combined[lane] = '0;
      end else if (s2_filler[lane]) begin
        combined[lane] = SOFT_POS_MAX;
      end else begin
        combined[lane] = combine_sum[lane];
      end
      history_hit = history_hit || (s2_lane_valid[lane] && (combine_h[lane] != '0));
    end
  end

  assign s2_last_beat = GROUP_W'((s2_bytes - 1'b1) >> BEAT_SHIFT);

  function automatic logic [ENTRY_W-1:0] next_entry(input logic [ENTRY_W-1:0] entry);
    return (entry == ENTRY_W'(ENTRIES - 1)) ? '0 : entry + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (block_take) begin
      history_top   <= '0;
      combined_cols <= '0;
    end else if (s2_valid) begin
      if (history_hit) begin
        history_top <= s2_col;
      end
      combined_cols[s2_col] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_col <= s2_col;
      s3_filler <= s2_filler;
      s3_sum <= combined;
      s3_lanes <= s2_lanes;
      s3_bytes <= s2_bytes;
      s3_addr <= s2_addr;
      s3_slot <= s2_slot;
      s3_last_beat <= s2_last_beat;
      s3_tail <= {s2_bytes[BEAT_SHIFT-1:0] == '0, s2_bytes[BEAT_SHIFT-1:0]};
    end
  end

  // bank copy keeps filler lanes at zero
  assign bank.wr_en   = s3_valid;
  assign bank.wr_bank = ctx_bank;
  assign bank.wr_col  = s3_col;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      bank.wr_data[lane] = s3_filler[lane] ? '0 : s3_sum[lane];
    end
  end

  // compress, and pack lane k into bits W k, leaving the bits past the last lane zero
  for (genvar lane = 0; lane < LANES; lane++) begin : g_compress
    uln_harq_compress u_compress (
        .format(ctx_format),
        .value (s3_sum[lane]),
        .code  (compressed[lane])
    );
  end

  always_comb begin
    packed_column = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      case (ctx_format)
        HARQ_FMT_6BIT: packed_column[6*lane+:6] = compressed[lane][5:0];
        HARQ_FMT_4BIT: packed_column[4*lane+:4] = compressed[lane][3:0];
        default: packed_column[SOFT_W*lane+:SOFT_W] = compressed[lane];
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid) begin
      entry_data[write_ptr] <= packed_column;
      entry_addr[write_ptr] <= s3_addr;
      entry_bytes[write_ptr] <= s3_bytes;
      entry_format[write_ptr] <= ctx_format;
      entry_lanes[write_ptr] <= s3_lanes;
      entry_slot[write_ptr] <= s3_slot;
      entry_last_beat[write_ptr] <= s3_last_beat;
      entry_tail[write_ptr] <= s3_tail;
    end
  end

  // write-back requests, none newly shown for a slot that has been killed
  assign request_open = entry_valid[request_ptr] && !entry_requested[request_ptr] &&
      !entry_dropped[request_ptr];
  assign request_drop = request_open && !request_shown && kill[entry_slot[request_ptr]];
  assign harq_wr.req_valid = request_open && (request_shown || !kill[entry_slot[request_ptr]]);
  assign harq_wr.req_addr = entry_addr[request_ptr];
  assign harq_wr.req_len = DMA_LEN_W'(entry_bytes[request_ptr]);
  assign harq_wr.req_slot = entry_slot[request_ptr];

  // write-back data, every request gets all of its beats
  assign harq_wr.dat_valid = entry_valid[data_ptr] && entry_requested[data_ptr];
  assign harq_wr.dat_last = (data_beat == entry_last_beat[data_ptr]);
  assign harq_wr.dat_count = harq_wr.dat_last ? entry_tail[data_ptr] : BEAT_COUNT_W'(AXI_BYTES);

  always_comb begin
    harq_wr.dat_data = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (data_beat == GROUP_W'(lane / AXI_BYTES)) begin
        harq_wr.dat_data[SOFT_W*(lane%AXI_BYTES)+:SOFT_W] = entry_data[data_ptr][lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= '0;
      entry_requested <= '0;
      entry_dropped <= '0;
      entry_count <= '0;
      write_ptr <= '0;
      request_ptr <= '0;
      data_ptr <= '0;
      data_beat <= '0;
      request_shown <= 1'b0;
    end else begin
      request_shown <= harq_wr.req_valid && !harq_wr.req_ready;
      entry_count   <= entry_count + ENTRY_COUNT_W'(s3_valid) - ENTRY_COUNT_W'(entry_free);
      if (s3_valid) begin
        entry_valid[write_ptr] <= 1'b1;
        write_ptr <= next_entry(write_ptr);
      end
      if (harq_wr.req_valid && harq_wr.req_ready) begin
        entry_requested[request_ptr] <= 1'b1;
        request_ptr <= next_entry(request_ptr);
      end else if (request_drop) begin
        entry_dropped[request_ptr] <= 1'b1;
        request_ptr <= next_entry(request_ptr);
      end
      if (harq_wr.dat_valid && harq_wr.dat_ready) begin
        data_beat <= harq_wr.dat_last ? '0 : data_beat + 1'b1;
      end
      if (entry_free) begin
        entry_valid[data_ptr] <= 1'b0;
        entry_requested[data_ptr] <= 1'b0;
        entry_dropped[data_ptr] <= 1'b0;
        data_ptr <= next_entry(data_ptr);
      end
    end
  end

  // completion
  always_ff @(posedge clk) begin
    if (block_take && !block.info.harq) begin
      done_core <= block.info.core;
      done_bank <= block.info.bank;
      done_top_col <= loaded.top_col;
      done_written <= loaded.written;
    end else if ((state == PASS_FINISH) && !s1_valid && !s2_valid && !s3_valid) begin
      done_core <= ctx_core;
      done_bank <= ctx_bank;
      done_top_col <= (history_top > in_top) ? history_top : in_top;
      done_written <= in_written | combined_cols;
    end
  end

endmodule
