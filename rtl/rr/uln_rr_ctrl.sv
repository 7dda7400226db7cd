module uln_rr_ctrl
  import uln_pkg::*;
  import uln_rr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic cmd_valid,
    output logic cmd_ready,
    input logic [SLOT_W-1:0] cmd_slot,
    input logic cmd_core,
    input logic cmd_bank,
    // verilator lint_off UNUSEDSIGNAL
    // decode settings of the block are not needed to fill a bank
    input uln_blk_params_t cmd_params,
    // verilator lint_on UNUSEDSIGNAL
    input logic [AXI_ADDR_W-1:0] cmd_llr_addr,
    input logic [AXI_ADDR_W-1:0] cmd_csi_addr,
    input logic cmd_csi_en,
    input logic [SCALE_W-1:0] cmd_scale,

    output logic llr_req_valid,
    input logic llr_req_ready,
    output logic [AXI_ADDR_W-1:0] llr_req_addr,
    output logic [DMA_LEN_W-1:0] llr_req_len,
    output logic [SLOT_W-1:0] llr_req_slot,

    output logic csi_req_valid,
    input logic csi_req_ready,
    output logic [AXI_ADDR_W-1:0] csi_req_addr,
    output logic [DMA_LEN_W-1:0] csi_req_len,
    output logic [SLOT_W-1:0] csi_req_slot,

    output logic ctx_valid,
    input logic ctx_ready,
    output scale_ctx_t scale_ctx,
    output select_ctx_t select_ctx,
    output bank_ctx_t bank_ctx
);

  localparam int unsigned SYM_DIV_W = E_W;
  localparam int unsigned COL_DIV_W = POS_W;
  localparam int unsigned GEO_STEPS = 7;
  localparam int unsigned WINDOW_W = $clog2(RUN_LLRS);
  localparam logic [COL_W-1:0] BG1_RESUME_COL = COL_W'(BG1_INFO_COLS);
  localparam logic [COL_W-1:0] BG2_RESUME_COL = COL_W'(BG2_INFO_COLS);

  typedef enum logic [1:0] {
    IDLE,
    SETUP,
    FINISH
  } state_e;

  typedef enum logic [2:0] {
    SYM_IDLE,
    SYM_GO,
    SYM_WAIT,
    SYM_MOD_GO,
    SYM_MOD_WAIT,
    SYM_DONE
  } sym_state_e;

  typedef enum logic [2:0] {
    COL_IDLE,
    COL_FILLER_GO,
    COL_FILLER_WAIT,
    COL_END_GO,
    COL_END_WAIT,
    COL_STREAM_GO,
    COL_STREAM_WAIT,
    COL_DONE
  } col_state_e;

  typedef enum logic [1:0] {
    PREP_RANK,
    PREP_WRAP,
    PREP_POS,
    PREP_OFFER
  } prep_step_e;

  state_e state;
  sym_state_e sym_state;
  col_state_e col_state;

  // command
  logic bg2;
  logic [ZC_W-1:0] zc;
  logic [K_W-1:0] k_prime;
  logic [K_W-1:0] k;
  logic [N_W-1:0] ncb;
  logic [N_W-1:0] k0;
  logic [E_W-1:0] e;
  logic [QM_W-1:0] qm;
  logic [SLOT_W-1:0] slot;
  logic core;
  logic bank;
  logic [AXI_ADDR_W-1:0] llr_addr;
  logic [AXI_ADDR_W-1:0] csi_addr;
  logic csi_en;
  logic [SCALE_W-1:0] scale;
  logic accept;

  // geometry, one step per cycle
  logic [GEO_STEPS-1:0] geo_step;
  logic geo_done;
  logic [POS_W-1:0] two_zc;
  logic [POS_W-1:0] filler_start;
  logic [POS_W-1:0] filler_end;
  logic [POS_W-1:0] filler_stop;
  logic [POS_W-1:0] filler_count;
  logic [POS_W-1:0] end_sum;
  logic [POS_W-1:0] cycle_len;
  logic [POS_W-1:0] k0_after;
  logic [POS_W-1:0] rank0_pre;
  logic [POS_W-1:0] rank0;
  logic filler;
  logic filler_to_end;
  logic k0_before;
  logic k0_inside;
  logic [BEATS_W-1:0] beats;

  // break points
  logic [COL_W-1:0] filler_col;
  logic [LANE_W-1:0] filler_lane;
  logic [COL_W-1:0] end_col;
  logic [LANE_W-1:0] end_lane;
  logic [COL_W-1:0] resume_col;
  logic [LANE_W-1:0] resume_room;
  logic [LANE_W-1:0] wrap_room;
  logic rooms_step;

  // symbols per stream and the stream-to-stream advance
  logic [E_W-1:0] symbols;
  logic [POS_W-1:0] stride;
  logic stride_valid;
  logic [RUN_COUNT_W-1:0] last_symbols;

  // stream start dividends
  logic [STREAM_W-1:0] prep_stream;
  prep_step_e prep_step;
  logic prep_finished;
  logic [POS_W:0] prep_sum;
  logic [POS_W-1:0] prep_rank;
  logic [POS_W-1:0] prep_pos;
  logic dividend_valid;
  logic [POS_W-1:0] dividend;
  logic [STREAM_W-1:0] dividend_stream;
  logic [POS_W:0] wrap_diff;

  // stream start cursors
  logic [STREAM_W-1:0] div_stream;
  logic post_valid;
  logic [STREAM_W-1:0] post_stream;
  logic [COL_W-1:0] post_col;
  logic [LANE_W-1:0] post_lane;
  logic room_valid;
  logic [STREAM_W-1:0] room_stream;
  logic [COL_W-1:0] room_col;
  logic [LANE_W-1:0] room_lane;
  logic [LANE_W-1:0] room_end;
  logic [QM_W-1:0] streams_done;
  cursor_t [MAX_QM-1:0] start;

  // requests and hand-off
  logic llr_pending;
  logic csi_pending;
  logic ctx_pushed;
  logic ready_to_push;

  // dividers
  logic sym_start_valid;
  logic sym_start_ready;
  logic [SYM_DIV_W-1:0] sym_dividend;
  logic [SYM_DIV_W-1:0] sym_divisor;
  logic sym_done_valid;
  logic [SYM_DIV_W-1:0] sym_quotient;
  // verilator lint_off UNUSEDSIGNAL
  // a remainder modulo the cycle length fits in POS_W bits
  logic [SYM_DIV_W-1:0] sym_remainder;
  // verilator lint_on UNUSEDSIGNAL
  logic col_start_valid;
  logic col_start_ready;
  logic [COL_DIV_W-1:0] col_dividend;
  logic [COL_DIV_W-1:0] col_divisor;
  logic col_done_valid;
  // verilator lint_off UNUSEDSIGNAL
  // a column index fits in COL_W bits
  logic [COL_DIV_W-1:0] col_quotient;
  // verilator lint_on UNUSEDSIGNAL
  logic [COL_DIV_W-1:0] col_remainder;

  function automatic logic [LANE_W-1:0] segment_end(input logic [COL_W-1:0] col);
    if (filler && col == filler_col) return filler_lane;
    if (col == end_col) return end_lane;
    return zc;
  endfunction

  assign cmd_ready = (state == IDLE);
  assign accept = cmd_valid && cmd_ready;
  assign geo_done = geo_step[GEO_STEPS-1];

  // main sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= IDLE;
      ctx_pushed <= 1'b0;
    end else begin
      unique case (state)
        IDLE: begin
          if (accept) begin
            state <= SETUP;
            ctx_pushed <= 1'b0;
          end
        end
        SETUP: begin
          if (ready_to_push) begin
            state <= FINISH;
          end
        end
        FINISH: begin
          if (ctx_valid && ctx_ready) begin
            ctx_pushed <= 1'b1;
          end
          if ((ctx_pushed || ctx_ready) && !llr_pending && !csi_pending) begin
            state <= IDLE;
          end
        end
        default: state <= IDLE;
      endcase
    end
  end

  assign ready_to_push = (sym_state == SYM_DONE) && (col_state == COL_DONE) && (streams_done == qm);

  always_ff @(posedge clk) begin
    if (accept) begin
      bg2 <= cmd_params.bg2;
      zc <= cmd_params.zc;
      k_prime <= cmd_params.k_prime;
      k <= cmd_params.k;
      ncb <= cmd_params.ncb;
      k0 <= cmd_params.k0;
      e <= cmd_params.e;
      qm <= cmd_params.qm;
      slot <= cmd_slot;
      core <= cmd_core;
      bank <= cmd_bank;
      llr_addr <= cmd_llr_addr;
      csi_addr <= cmd_csi_addr;
      csi_en <= cmd_csi_en;
      scale <= cmd_scale;
    end
  end

  // filler range, circular-buffer length without filler, rank of k0
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      geo_step <= '0;
    end else begin
      geo_step <= {geo_step[GEO_STEPS-2:0], accept};
      if (state == IDLE) begin
        geo_step[GEO_STEPS-1] <= 1'b0;
      end else if (geo_done) begin
        geo_step[GEO_STEPS-1] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      two_zc <= POS_W'({cmd_params.zc, 1'b0});
    end
    if (geo_step[0]) begin
      filler_start <= POS_W'(k_prime) - two_zc;
      filler_end <= POS_W'(k) - two_zc;
      end_sum <= ncb + two_zc;
      beats <= BEATS_W'(e[E_W-1:WINDOW_W]) + BEATS_W'(e[WINDOW_W-1:0] != '0);
    end
    if (geo_step[1]) begin
      filler <= (k > k_prime) && (filler_start < ncb);
      filler_to_end <= (filler_end >= ncb);
      filler_stop <= (filler_end < ncb) ? filler_end : ncb;
    end
    if (geo_step[2]) begin
      filler_count <= filler ? filler_stop - filler_start : '0;
      resume_col   <= filler_to_end ? FIRST_COL : (bg2 ? BG2_RESUME_COL : BG1_RESUME_COL);
    end
    if (geo_step[3]) begin
      cycle_len <= ncb - filler_count;
      k0_after  <= k0 - filler_count;
      k0_before <= k0 < filler_start;
      k0_inside <= filler && k0 < filler_stop;
    end
    if (geo_step[4]) begin
      rank0_pre <= k0_before ? k0 : (k0_inside ? filler_start : k0_after);
    end
    // k0 inside a filler range that runs to Ncb has the rank of position 0
    if (geo_step[5]) begin
      rank0 <= (rank0_pre == cycle_len) ? '0 : rank0_pre;
    end
  end

  // symbols per stream, then their count modulo the cycle length
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sym_state <= SYM_IDLE;
      stride_valid <= 1'b0;
    end else begin
      if (accept) begin
        stride_valid <= 1'b0;
      end
      unique case (sym_state)
        SYM_IDLE: begin
          if (accept) begin
            sym_state <= SYM_GO;
          end
        end
        SYM_GO: begin
          if (sym_start_ready) begin
            sym_state <= SYM_WAIT;
          end
        end
        SYM_WAIT: begin
          if (sym_done_valid) begin
            sym_state <= SYM_MOD_GO;
          end
        end
        SYM_MOD_GO: begin
          if (geo_done && sym_start_ready) begin
            sym_state <= SYM_MOD_WAIT;
          end
        end
        SYM_MOD_WAIT: begin
          if (sym_done_valid) begin
            sym_state <= SYM_DONE;
            stride_valid <= 1'b1;
          end
        end
        SYM_DONE: begin
          if (accept) begin
            sym_state <= SYM_GO;
          end else if (state == IDLE) begin
            sym_state <= SYM_IDLE;
          end
        end
        default: sym_state <= SYM_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (sym_state == SYM_WAIT && sym_done_valid) begin
      symbols <= sym_quotient;
      last_symbols <= (sym_quotient[WINDOW_W-1:0] == '0) ? RUN_COUNT_W'(RUN_LLRS)
          : RUN_COUNT_W'(sym_quotient[WINDOW_W-1:0]);
    end
    if (sym_state == SYM_MOD_WAIT && sym_done_valid) begin
      stride <= POS_W'(sym_remainder);
    end
  end

  assign sym_start_valid = (sym_state == SYM_GO) || (sym_state == SYM_MOD_GO && geo_done);
  assign sym_dividend = (sym_state == SYM_GO) ? e : symbols;
  assign sym_divisor = (sym_state == SYM_GO) ? SYM_DIV_W'(qm) : SYM_DIV_W'(cycle_len);

  uln_divider #(
      .WIDTH(SYM_DIV_W)
  ) u_sym_div (
      .clk(clk),
      .rst_n(rst_n),
      .start_valid(sym_start_valid),
      .start_ready(sym_start_ready),
      .dividend(sym_dividend),
      .divisor(sym_divisor),
      .done_valid(sym_done_valid),
      .done_ready(1'b1),
      .quotient(sym_quotient),
      .remainder(sym_remainder)
  );

  // rank, position and dividend of each stream's first entry
  assign wrap_diff = prep_sum - {1'b0, cycle_len};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prep_stream <= '0;
      prep_step <= PREP_RANK;
      prep_finished <= 1'b0;
      dividend_valid <= 1'b0;
    end else begin
      if (state == IDLE) begin
        prep_stream <= '0;
        prep_step <= PREP_RANK;
        prep_finished <= 1'b0;
      end else if (state == SETUP && !prep_finished) begin
        unique case (prep_step)
          PREP_RANK: begin
            if (prep_stream == '0 && geo_done) begin
              prep_step <= PREP_POS;
            end else if (prep_stream != '0 && stride_valid) begin
              prep_step <= PREP_WRAP;
            end
          end
          PREP_WRAP: prep_step <= PREP_POS;
          PREP_POS:  prep_step <= PREP_OFFER;
          PREP_OFFER: begin
            if (!dividend_valid) begin
              prep_step   <= PREP_RANK;
              prep_stream <= prep_stream + 1'b1;
              if ({1'b0, prep_stream} == qm - 1'b1) begin
                prep_finished <= 1'b1;
              end
            end
          end
          default:   prep_step <= PREP_RANK;
        endcase
      end
      if (state == SETUP && !prep_finished && prep_step == PREP_OFFER && !dividend_valid) begin
        dividend_valid <= 1'b1;
      end else if (col_state == COL_STREAM_GO && col_start_ready) begin
        dividend_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == SETUP && !prep_finished) begin
      unique case (prep_step)
        PREP_RANK: begin
          if (prep_stream == '0) begin
            prep_rank <= rank0;
          end else begin
            prep_sum <= {1'b0, prep_rank} + {1'b0, stride};
          end
        end
        PREP_WRAP: prep_rank <= wrap_diff[POS_W] ? prep_sum[POS_W-1:0] : wrap_diff[POS_W-1:0];
        PREP_POS:  prep_pos <= (prep_rank < filler_start) ? prep_rank : prep_rank + filler_count;
        PREP_OFFER: begin
          if (!dividend_valid) begin
            dividend <= prep_pos + two_zc;
            dividend_stream <= prep_stream;
          end
        end
        default:   ;
      endcase
    end
  end

  // columns and lanes of the filler start, of Ncb and of each stream start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      col_state <= COL_IDLE;
    end else begin
      unique case (col_state)
        COL_IDLE: begin
          if (accept) begin
            col_state <= COL_FILLER_GO;
          end
        end
        COL_FILLER_GO: begin
          if (col_start_ready) begin
            col_state <= COL_FILLER_WAIT;
          end
        end
        COL_FILLER_WAIT: begin
          if (col_done_valid) begin
            col_state <= COL_END_GO;
          end
        end
        COL_END_GO: begin
          if (col_start_ready) begin
            col_state <= COL_END_WAIT;
          end
        end
        COL_END_WAIT: begin
          if (col_done_valid) begin
            col_state <= COL_STREAM_GO;
          end
        end
        COL_STREAM_GO: begin
          if (dividend_valid && col_start_ready) begin
            col_state <= COL_STREAM_WAIT;
          end
        end
        COL_STREAM_WAIT: begin
          if (col_done_valid) begin
            col_state <= ({1'b0, div_stream} == qm - 1'b1) ? COL_DONE : COL_STREAM_GO;
          end
        end
        COL_DONE: begin
          if (accept) begin
            col_state <= COL_FILLER_GO;
          end else if (state == IDLE) begin
            col_state <= COL_IDLE;
          end
        end
        default: col_state <= COL_IDLE;
      endcase
    end
  end

  always_comb begin
    col_start_valid = 1'b0;
    col_dividend = COL_DIV_W'(k_prime);
    unique case (col_state)
      COL_FILLER_GO: col_start_valid = 1'b1;
      COL_END_GO: begin
        col_start_valid = 1'b1;
        col_dividend = end_sum;
      end
      COL_STREAM_GO: begin
        col_start_valid = dividend_valid;
        col_dividend = dividend;
      end
      default: ;
    endcase
  end

  assign col_divisor = COL_DIV_W'(zc);

  uln_divider #(
      .WIDTH(COL_DIV_W)
  ) u_col_div (
      .clk(clk),
      .rst_n(rst_n),
      .start_valid(col_start_valid),
      .start_ready(col_start_ready),
      .dividend(col_dividend),
      .divisor(col_divisor),
      .done_valid(col_done_valid),
      .done_ready(1'b1),
      .quotient(col_quotient),
      .remainder(col_remainder)
  );

  // A break point on a column boundary is kept as the end of the column
  // before it, so a cursor never sits on an empty segment.
  always_ff @(posedge clk) begin
    if (col_state == COL_FILLER_WAIT && col_done_valid) begin
      if (col_remainder == '0) begin
        filler_col  <= COL_W'(col_quotient) - 1'b1;
        filler_lane <= zc;
      end else begin
        filler_col  <= COL_W'(col_quotient);
        filler_lane <= LANE_W'(col_remainder);
      end
    end
    if (col_state == COL_END_WAIT && col_done_valid) begin
      if (col_remainder == '0) begin
        end_col  <= COL_W'(col_quotient) - 1'b1;
        end_lane <= zc;
      end else begin
        end_col  <= COL_W'(col_quotient);
        end_lane <= LANE_W'(col_remainder);
      end
    end
    if (rooms_step) begin
      resume_room <= segment_end(resume_col);
      wrap_room   <= segment_end(FIRST_COL);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rooms_step <= 1'b0;
    end else begin
      rooms_step <= (col_state == COL_END_WAIT) && col_done_valid;
    end
  end

  // first room of each stream cursor
  always_ff @(posedge clk) begin
    if (col_state == COL_STREAM_GO && dividend_valid && col_start_ready) begin
      div_stream <= dividend_stream;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      post_valid   <= 1'b0;
      room_valid   <= 1'b0;
      streams_done <= '0;
    end else begin
      post_valid <= (col_state == COL_STREAM_WAIT) && col_done_valid;
      room_valid <= post_valid;
      if (state == IDLE) begin
        streams_done <= '0;
      end else if (room_valid) begin
        streams_done <= streams_done + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if ((col_state == COL_STREAM_WAIT) && col_done_valid) begin
      post_stream <= div_stream;
      post_col <= COL_W'(col_quotient);
      post_lane <= LANE_W'(col_remainder);
    end
    if (post_valid) begin
      room_stream <= post_stream;
      room_col <= post_col;
      room_lane <= post_lane;
      room_end <= segment_end(post_col);
    end
    if (room_valid) begin
      start[room_stream] <= '{col: room_col, lane: room_lane, room: room_end - room_lane};
    end
  end

  // read requests, the whole block in one each
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      llr_pending <= 1'b0;
      csi_pending <= 1'b0;
    end else begin
      if (accept) begin
        llr_pending <= 1'b1;
      end else if (llr_req_ready) begin
        llr_pending <= 1'b0;
      end
      if (sym_state == SYM_WAIT && sym_done_valid && csi_en) begin
        csi_pending <= 1'b1;
      end else if (csi_req_ready) begin
        csi_pending <= 1'b0;
      end
    end
  end

  assign llr_req_valid = llr_pending;
  assign llr_req_addr = llr_addr;
  assign llr_req_len = DMA_LEN_W'(e);
  assign llr_req_slot = slot;

  assign csi_req_valid = csi_pending;
  assign csi_req_addr = csi_addr;
  assign csi_req_len = DMA_LEN_W'(symbols);
  assign csi_req_slot = slot;

  // contexts for the stages
  assign ctx_valid = (state == FINISH) && !ctx_pushed;

  assign scale_ctx = '{
          qm: qm,
          csi_en: csi_en,
          scale: scale,
          beats: beats,
          last_symbols: last_symbols
      };

  assign select_ctx = '{
          zc: zc,
          filler: filler,
          filler_col: filler_col,
          filler_lane: filler_lane,
          end_col: end_col,
          end_lane: end_lane,
          resume_col: resume_col,
          resume_room: resume_room,
          wrap_room: wrap_room,
          start: start
      };

  assign bank_ctx = '{core: core, bank: bank};

endmodule
