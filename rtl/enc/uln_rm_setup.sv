module uln_rm_setup
  import uln_pkg::*;
  import uln_rm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic entry_valid,
    output logic entry_ready,
    input rm_entry_t entry,

    output logic ctx_valid,
    input logic ctx_ready,
    output rm_ctx_t ctx
);

  localparam int unsigned DIV_W = E_W;

  typedef enum logic [3:0] {
    S_IDLE,
    S_RANGE,
    S_RING,
    S_START,
    S_SYMBOLS,
    S_STEP,
    S_STREAM,
    S_WRAP,
    S_POSITION,
    S_COLUMN,
    S_DONE
  } state_e;

  state_e state;

  // block geometry in circular-buffer positions
  logic [N_W-1:0] ncb;
  logic [N_W-1:0] k0;
  logic [N_W-1:0] filler_start;
  logic [N_W-1:0] filler_end;
  logic [N_W-1:0] filler_count;
  logic [N_W-1:0] ring;
  logic filler;
  logic [N_W-1:0] two_zc;
  logic [E_W-1:0] e;
  logic [3:0] qm;
  logic [ZC_W-1:0] zc;
  logic [N_W-1:0] step;
  logic [N_W-1:0] start;
  logic [N_W:0] start_sum;
  logic [N_W-1:0] filler_shift;
  logic [N_W-1:0] position;
  logic [STREAM_W-1:0] stream;

  // one divider for E / Qm, the stream step modulo the ring, and each start column
  logic div_start;
  logic div_start_ready;
  logic div_done;
  logic [DIV_W-1:0] div_dividend;
  logic [DIV_W-1:0] div_divisor;
  logic [DIV_W-1:0] div_quotient;
  // a remainder is below its divisor, so only the position bits are read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DIV_W-1:0] div_remainder;
  /* verilator lint_on UNUSEDSIGNAL */
  logic div_busy;

  uln_divider #(
      .WIDTH(DIV_W)
  ) u_div (
      .clk(clk),
      .rst_n(rst_n),
      .start_valid(div_start),
      .start_ready(div_start_ready),
      .dividend(div_dividend),
      .divisor(div_divisor),
      .done_valid(div_done),
      .done_ready(1'b1),
      .quotient(div_quotient),
      .remainder(div_remainder)
  );

  assign div_start = !div_busy && div_start_ready &&
      ((state == S_SYMBOLS) || (state == S_STEP) || (state == S_COLUMN));

  always_comb begin
    div_dividend = DIV_W'(e);
    div_divisor  = DIV_W'(qm);
    if (state == S_STEP) begin
      div_dividend = DIV_W'(ctx.symbols);
      div_divisor  = DIV_W'(ring);
    end else if (state == S_COLUMN) begin
      div_dividend = DIV_W'(position);
      div_divisor  = DIV_W'(zc);
    end
  end

  assign entry_ready = (state == S_IDLE) && !ctx_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= S_IDLE;
      ctx_valid <= 1'b0;
      div_busy <= 1'b0;
    end else begin
      if (ctx_valid && ctx_ready) begin
        ctx_valid <= 1'b0;
      end
      if (div_start) begin
        div_busy <= 1'b1;
      end else if (div_done) begin
        div_busy <= 1'b0;
      end

      unique case (state)
        S_IDLE: begin
          if (entry_valid && entry_ready) begin
            if (entry.job_end) begin
              ctx_valid <= 1'b1;
            end else begin
              state <= S_RANGE;
            end
          end
        end
        S_RANGE: state <= S_RING;
        S_RING: state <= S_START;
        S_START: state <= S_SYMBOLS;
        S_SYMBOLS: if (div_done) state <= S_STEP;
        S_STEP: if (div_done) state <= S_POSITION;
        S_STREAM: state <= S_WRAP;
        S_WRAP: state <= S_POSITION;
        S_POSITION: state <= S_COLUMN;
        S_COLUMN: begin
          if (div_done) begin
            if (32'(stream) + 1 == 32'(qm)) begin
              state <= S_DONE;
            end else begin
              state <= S_STREAM;
            end
          end
        end
        S_DONE: begin
          ctx_valid <= 1'b1;
          state <= S_IDLE;
        end
        default: state <= S_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    unique case (state)
      S_IDLE: begin
        if (entry_valid && entry_ready) begin
          ctx <= '0;
          ctx.job_end <= entry.job_end;
          ctx.slot <= entry.slot;
          ctx.end_status <= entry.end_status;
          ctx.block <= entry.params.block;
          ctx.blocks <= entry.params.blocks;
          ctx.zc <= entry.params.zc;
          ctx.qm <= entry.params.qm;
          ctx.resume_col <= entry.params.bg2 ? COL_W'(BG2_INFO_COLS) : COL_W'(BG1_INFO_COLS);
          zc <= entry.params.zc;
          qm <= entry.params.qm;
          e <= entry.params.e;
          ncb <= entry.params.ncb;
          k0 <= entry.params.k0;
          two_zc <= N_W'({entry.params.zc, 1'b0});
          filler_start <= N_W'(entry.params.k_prime);
          filler_end <= N_W'(entry.params.k);
          stream <= '0;
        end
      end

      // filler range and ring length
      S_RANGE: begin
        filler_start <= filler_start - two_zc;
        filler_end   <= filler_end - two_zc;
      end

      S_RING: begin
        if (filler_start >= ncb) begin
          filler_count <= '0;
        end else if (filler_end >= ncb) begin
          filler_count <= ncb - filler_start;
        end else begin
          filler_count <= filler_end - filler_start;
        end
        filler <= (filler_start < ncb) && (filler_end < ncb);
      end

      // first non-filler position at or after k0, counted without filler
      S_START: begin
        ring <= ncb - filler_count;
        filler_shift <= filler_count + two_zc;
        ctx.ring <= ncb - filler_count;
        ctx.filler <= filler;
        ctx.filler_start <= filler_start;
        if (k0 < filler_start) begin
          start <= k0;
        end else if (k0 < filler_end) begin
          start <= (filler_end >= ncb) ? '0 : filler_start;
        end else begin
          start <= k0 - filler_count;
        end
      end

      S_SYMBOLS: if (div_done) ctx.symbols <= E_W'(div_quotient);

      S_STEP: if (div_done) step <= N_W'(div_remainder);

      S_STREAM: begin
        stream <= stream + 1'b1;
        start_sum <= {1'b0, start} + {1'b0, step};
      end

      S_WRAP: begin
        start <= (start_sum >= {1'b0, ring}) ? N_W'(start_sum - {1'b0, ring}) : N_W'(start_sum);
      end

      S_POSITION: begin
        position <= start + ((filler && start >= filler_start) ? filler_shift : two_zc);
        ctx.cursor[stream].event_room <= (filler && start < filler_start) ?
            filler_start - start : ring - start;
        ctx.cursor[stream].event_wrap <= !(filler && start < filler_start);
      end

      S_COLUMN: begin
        if (div_done) begin
          ctx.cursor[stream].col <= COL_W'(div_quotient);
          ctx.cursor[stream].lane <= ZC_W'(div_remainder);
          ctx.cursor[stream].lane_room <= zc - ZC_W'(div_remainder);
        end
      end

      default: ;
    endcase
  end

endmodule
