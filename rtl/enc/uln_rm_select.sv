module uln_rm_select
  import uln_pkg::*;
  import uln_rm_pkg::*;
#(
    parameter int unsigned LANES = 384
) (
    input logic clk,
    input logic rst_n,

    input logic ctx_valid,
    output logic ctx_ready,
    input rm_ctx_t ctx,

    input logic [MAX_JOB_SLOTS-1:0] drop,

    input logic cw_valid,
    output logic cw_rd_en,
    output logic [COL_W-1:0] cw_rd_col,
    input logic [LANES-1:0] cw_rd_data,
    output logic cw_release,

    output logic run_valid,
    input logic run_ready,
    output rm_run_t run
);

  localparam int unsigned RUN_DEPTH = 8;
  localparam int unsigned CREDIT_W = $clog2(RUN_DEPTH + 1) + 1;
  localparam int unsigned DRAIN = ENC_RD_LATENCY + 2;
  localparam int unsigned DRAIN_W = $clog2(DRAIN + 1);
  localparam int unsigned OFF_W = $clog2(RUN_BITS);

  typedef enum logic [2:0] {
    W_IDLE,
    W_RUN,
    W_DRAIN,
    W_GAP
  } state_e;

  // one column read, or a job end passing through
  typedef struct packed {
    logic job_end;
    logic run_end;
    logic [SLOT_W-1:0] slot;
    logic [7:0] end_status;
    logic [BLOCK_W-1:0] blocks;
    logic [3:0] qm;
    logic [STREAM_W-1:0] stream;
    logic [ZC_W-1:0] lane;
    logic [RUN_LEN_W-1:0] len;
    logic [OFF_W-1:0] off;
    logic [RUN_LEN_W-1:0] run_len;
  } piece_t;

  state_e state;
  // the job fields of a block context are not needed once the block is under way
  /* verilator lint_off UNUSEDSIGNAL */
  rm_ctx_t cur;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [N_W-1:0] after_filler;
  logic [E_W-1:0] symbols_left;
  logic [RUN_LEN_W-1:0] run_len;
  logic [RUN_LEN_W-1:0] run_left;
  logic [OFF_W-1:0] run_off;
  logic [STREAM_W-1:0] stream;
  logic [DRAIN_W-1:0] drain;

  // output credits
  logic [$clog2(RUN_DEPTH + 1)-1:0] run_count;
  logic [CREDIT_W-1:0] inflight;
  logic credit_ok;
  logic push;

  assign credit_ok = (CREDIT_W'(run_count) + inflight) < CREDIT_W'(RUN_DEPTH);

  // piece of the current stream
  rm_cursor_t cursor;
  rm_cursor_t cursor_next;
  logic [RUN_LEN_W-1:0] len;
  logic run_done;
  logic window_done;
  logic block_done;
  logic issue;
  logic start_block;
  logic start_skip;
  logic start_end;
  logic [E_W-1:0] symbols_next;

  assign cursor = cur.cursor[stream];

  always_comb begin
    logic [N_W-1:0] limit;
    limit = N_W'(run_left);
    if (N_W'(cursor.lane_room) < limit) begin
      limit = N_W'(cursor.lane_room);
    end
    if (cursor.event_room < limit) begin
      limit = cursor.event_room;
    end
    len = RUN_LEN_W'(limit);
  end

  always_comb begin
    cursor_next = cursor;
    if (N_W'(len) == cursor.event_room) begin
      cursor_next.lane = '0;
      cursor_next.lane_room = cur.zc;
      if (cursor.event_wrap) begin
        cursor_next.col = COL_W'(2);
        cursor_next.event_room = cur.filler ? cur.filler_start : cur.ring;
        cursor_next.event_wrap = !cur.filler;
      end else begin
        cursor_next.col = cur.resume_col;
        cursor_next.event_room = after_filler;
        cursor_next.event_wrap = 1'b1;
      end
    end else begin
      cursor_next.event_room = cursor.event_room - N_W'(len);
      if (ZC_W'(len) == cursor.lane_room) begin
        cursor_next.col = cursor.col + 1'b1;
        cursor_next.lane = '0;
        cursor_next.lane_room = cur.zc;
      end else begin
        cursor_next.lane = cursor.lane + ZC_W'(len);
        cursor_next.lane_room = cursor.lane_room - ZC_W'(len);
      end
    end
  end

  assign issue = (state == W_RUN) && credit_ok;
  assign run_done = (len == run_left);
  assign window_done = run_done && (32'(stream) + 1 == 32'(cur.qm));
  assign symbols_next = symbols_left - E_W'(run_len);
  assign block_done = window_done && (symbols_next == '0);

  assign start_end = (state == W_IDLE) && ctx_valid && ctx.job_end && credit_ok;
  assign start_skip = (state == W_IDLE) && ctx_valid && !ctx.job_end && cw_valid && drop[ctx.slot];
  assign start_block = (state == W_IDLE) && ctx_valid && !ctx.job_end && cw_valid &&
      !drop[ctx.slot];
  assign ctx_ready = start_end || start_skip || start_block;

  assign cw_rd_en = issue;
  assign cw_rd_col = cursor.col;
  assign cw_release = start_skip || ((state == W_DRAIN) && (drain == '0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= W_IDLE;
      drain <= '0;
    end else begin
      unique case (state)
        W_IDLE: begin
          if (start_block) begin
            state <= W_RUN;
          end else if (start_skip) begin
            state <= W_GAP;
          end
        end
        W_RUN: begin
          if (issue && block_done) begin
            state <= W_DRAIN;
            drain <= DRAIN_W'(DRAIN);
          end
        end
        W_DRAIN: begin
          if (drain == '0) begin
            state <= W_GAP;
          end else begin
            drain <= drain - 1'b1;
          end
        end
        W_GAP:   state <= W_IDLE;
        default: state <= W_IDLE;
      endcase
    end
  end

  function automatic logic [RUN_LEN_W-1:0] first_run(input logic [E_W-1:0] symbols);
    return (symbols < E_W'(RUN_BITS)) ? RUN_LEN_W'(symbols) : RUN_LEN_W'(RUN_BITS);
  endfunction

  always_ff @(posedge clk) begin
    if (start_block) begin
      cur <= ctx;
      after_filler <= ctx.ring - ctx.filler_start;
      symbols_left <= ctx.symbols;
      run_len <= first_run(ctx.symbols);
      run_left <= first_run(ctx.symbols);
      run_off <= '0;
      stream <= '0;
    end else if (issue) begin
      cur.cursor[stream] <= cursor_next;
      if (!run_done) begin
        run_left <= run_left - len;
        run_off  <= run_off + OFF_W'(len);
      end else if (!window_done) begin
        stream   <= stream + 1'b1;
        run_left <= run_len;
        run_off  <= '0;
      end else begin
        stream <= '0;
        symbols_left <= symbols_next;
        run_len <= first_run(symbols_next);
        run_left <= first_run(symbols_next);
        run_off <= '0;
      end
    end
  end

  // read pipeline, data returns ENC_RD_LATENCY cycles after the read
  logic [ENC_RD_LATENCY-1:0] pipe_valid;
  piece_t pipe[ENC_RD_LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid <= '0;
    end else begin
      pipe_valid <= ENC_RD_LATENCY'({pipe_valid, issue || start_end});
    end
  end

  always_ff @(posedge clk) begin
    pipe[0] <= '0;
    if (start_end) begin
      pipe[0].job_end <= 1'b1;
      pipe[0].run_end <= 1'b1;
      pipe[0].slot <= ctx.slot;
      pipe[0].end_status <= ctx.end_status;
      pipe[0].blocks <= ctx.blocks;
    end else begin
      pipe[0].run_end <= run_done;
      pipe[0].slot <= cur.slot;
      pipe[0].qm <= cur.qm;
      pipe[0].stream <= stream;
      pipe[0].lane <= cursor.lane;
      pipe[0].len <= len;
      pipe[0].off <= run_off;
      pipe[0].run_len <= run_len;
    end
    for (int stage = 1; stage < int'(ENC_RD_LATENCY); stage++) begin
      pipe[stage] <= pipe[stage-1];
    end
  end

  // stage X, the piece moved to lane 0
  logic x_valid;
  // the lane is spent once the column has been shifted
  /* verilator lint_off UNUSEDSIGNAL */
  piece_t x_piece;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RUN_BITS-1:0] x_bits;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x_valid <= 1'b0;
    end else begin
      x_valid <= pipe_valid[ENC_RD_LATENCY-1];
    end
  end

  always_ff @(posedge clk) begin
    x_piece <= pipe[ENC_RD_LATENCY-1];
    x_bits  <= RUN_BITS'(cw_rd_data >> pipe[ENC_RD_LATENCY-1].lane);
  end

  // stage A, the piece placed in its run
  logic [RUN_BITS-1:0] acc;
  logic [RUN_BITS-1:0] placed;
  rm_run_t run_in;

  always_comb begin
    logic [RUN_BITS-1:0] mask;
    mask = (x_piece.len == RUN_LEN_W'(RUN_BITS)) ? '1 : ~({RUN_BITS{1'b1}} << x_piece.len);
    placed = (x_bits & mask) << x_piece.off;
    run_in = '0;
    run_in.job_end = x_piece.job_end;
    run_in.slot = x_piece.slot;
    run_in.end_status = x_piece.end_status;
    run_in.blocks = x_piece.blocks;
    run_in.qm = x_piece.qm;
    run_in.stream = x_piece.stream;
    run_in.len = x_piece.run_len;
    run_in.bits = acc | placed;
  end

  assign push = x_valid && x_piece.run_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc <= '0;
      inflight <= '0;
    end else begin
      if (x_valid) begin
        acc <= x_piece.run_end ? '0 : (acc | placed);
      end
      inflight <= inflight + CREDIT_W'((issue && run_done) || start_end) - CREDIT_W'(push);
    end
  end

  // pushes are bounded by the credits, which the bound checker confirms
  /* verilator lint_off PINCONNECTEMPTY */
  uln_fifo #(
      .WIDTH($bits(rm_run_t)),
      .DEPTH(RUN_DEPTH)
  ) u_runs (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(push),
      .push_ready(),
      .push_data(run_in),
      .pop_valid(run_valid),
      .pop_ready(run_ready),
      .pop_data(run),
      .count(run_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
