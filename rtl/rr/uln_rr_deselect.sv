module uln_rr_deselect
  import uln_pkg::*;
  import uln_rr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic ctx_valid,
    output logic ctx_ready,
    input select_ctx_t ctx,

    input  logic in_valid,
    output logic in_ready,
    input  run_t in_run,

    output logic   out_valid,
    input  logic   out_ready,
    output piece_t out_piece
);

  localparam int unsigned SHIFT_W = $clog2(RUN_LLRS);

  // block geometry
  logic active;
  logic [ZC_W-1:0] zc;
  logic filler;
  logic [COL_W-1:0] filler_col;
  logic [COL_W-1:0] filler_col_prev;
  logic [LANE_W-1:0] filler_lane;
  logic [COL_W-1:0] end_col;
  logic [COL_W-1:0] end_col_prev;
  logic [LANE_W-1:0] end_lane;
  logic [COL_W-1:0] resume_col;
  logic [LANE_W-1:0] resume_room;
  logic [LANE_W-1:0] wrap_room;
  cursor_t [MAX_QM-1:0] cursor;

  // progress through the current run
  logic partial;
  logic [RUN_COUNT_W-1:0] rest_q;
  logic [SHIFT_W-1:0] offset_q;

  cursor_t cur;
  cursor_t cur_next;
  logic [RUN_COUNT_W-1:0] rest;
  logic [SHIFT_W-1:0] offset;
  logic [LANE_W-1:0] rest_wide;
  logic fits;
  logic finish;
  logic [RUN_COUNT_W-1:0] count;
  logic advance;
  logic emit;
  logic [LANE_W-1:0] next_room;

  // piece pipeline
  logic split_valid;
  piece_t split_piece;
  logic [SHIFT_W-1:0] split_offset;
  logic align_valid;
  piece_t align_piece;

  assign advance = !align_valid || out_ready;
  assign ctx_ready = !active;

  assign cur = cursor[in_run.stream];
  assign rest = partial ? rest_q : in_run.count;
  assign offset = partial ? offset_q : '0;
  assign rest_wide = LANE_W'(rest);
  assign fits = rest_wide < cur.room;
  assign finish = rest_wide <= cur.room;
  assign count = finish ? rest : RUN_COUNT_W'(cur.room);
  assign emit = active && in_valid && advance;
  assign in_ready = emit && finish;

  // cursor after this piece
  always_comb begin
    next_room = zc;
    if (filler && cur.col == filler_col_prev) begin
      next_room = filler_lane;
    end else if (cur.col == end_col_prev) begin
      next_room = end_lane;
    end

    cur_next = '{col: cur.col, lane: cur.lane + rest_wide, room: cur.room - rest_wide};
    if (!fits) begin
      if (filler && cur.col == filler_col) begin
        cur_next = '{col: resume_col, lane: '0, room: resume_room};
      end else if (cur.col == end_col) begin
        cur_next = '{col: FIRST_COL, lane: '0, room: wrap_room};
      end else begin
        cur_next = '{col: cur.col + 1'b1, lane: '0, room: next_room};
      end
    end
  end

  // block and run state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active  <= 1'b0;
      partial <= 1'b0;
    end else begin
      if (!active && ctx_valid) begin
        active  <= 1'b1;
        partial <= 1'b0;
      end else if (emit) begin
        partial <= !finish;
        if (finish && in_run.block_last) begin
          active <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!active && ctx_valid) begin
      zc <= ctx.zc;
      filler <= ctx.filler;
      filler_col <= ctx.filler_col;
      filler_col_prev <= ctx.filler_col - 1'b1;
      filler_lane <= ctx.filler_lane;
      end_col <= ctx.end_col;
      end_col_prev <= ctx.end_col - 1'b1;
      end_lane <= ctx.end_lane;
      resume_col <= ctx.resume_col;
      resume_room <= ctx.resume_room;
      wrap_room <= ctx.wrap_room;
      cursor <= ctx.start;
    end else if (emit) begin
      cursor[in_run.stream] <= cur_next;
      if (!finish) begin
        rest_q   <= rest - count;
        offset_q <= offset + SHIFT_W'(count);
      end
    end
  end

  // split stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      split_valid <= 1'b0;
      align_valid <= 1'b0;
    end else if (advance) begin
      split_valid <= emit;
      align_valid <= split_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      split_piece <= '{
          col: cur.col,
          lane: cur.lane,
          count: count,
          block_last: finish && in_run.block_last,
          llr: in_run.llr
      };
      split_offset <= offset;
    end
  end

  // move the piece to llr 0 and clear the llrs past its end
  always_ff @(posedge clk) begin
    if (advance && split_valid) begin
      piece_t aligned;
      aligned = split_piece;
      aligned.llr = split_piece.llr >> (CH_LLR_W * split_offset);
      for (int i = 0; i < RUN_LLRS; i++) begin
        if (RUN_COUNT_W'(i) >= split_piece.count) begin
          aligned.llr[i] = '0;
        end
      end
      align_piece <= aligned;
    end
  end

  assign out_valid = align_valid;
  assign out_piece = align_piece;

endmodule
