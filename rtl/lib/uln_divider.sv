module uln_divider #(
    parameter int unsigned WIDTH = 32
) (
    input logic clk,
    input logic rst_n,
    input logic start_valid,
    output logic start_ready,
    input logic [WIDTH-1:0] dividend,
    input logic [WIDTH-1:0] divisor,
    output logic done_valid,
    input logic done_ready,
    output logic [WIDTH-1:0] quotient,
    output logic [WIDTH-1:0] remainder
);

  localparam int unsigned COUNT_W = $clog2(WIDTH + 1);

  typedef enum logic [1:0] {
    IDLE,
    RUN,
    DONE
  } state_e;

  state_e state;
  logic [COUNT_W-1:0] bits_left;
  logic [WIDTH-1:0] divisor_q;
  logic [WIDTH:0] trial;

  assign start_ready = (state == IDLE);
  assign done_valid = (state == DONE);

  // one quotient bit per cycle, restoring
  assign trial = {remainder, quotient[WIDTH-1]} - {1'b0, divisor_q};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= IDLE;
      bits_left <= '0;
    end else begin
      case (state)
        IDLE: begin
          if (start_valid) begin
            state <= RUN;
            bits_left <= COUNT_W'(WIDTH);
          end
        end
        RUN: begin
          bits_left <= bits_left - 1'b1;
          if (bits_left == COUNT_W'(1)) begin
            state <= DONE;
          end
        end
        DONE: begin
          if (done_ready) begin
            state <= IDLE;
          end
        end
        default: state <= IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == IDLE && start_valid) begin
      quotient <= dividend;
      remainder <= '0;
      divisor_q <= divisor;
    end else if (state == RUN) begin
      if (!trial[WIDTH]) begin
        remainder <= trial[WIDTH-1:0];
        quotient <= {quotient[WIDTH-2:0], 1'b1};
      end else begin
        remainder <= {remainder[WIDTH-2:0], quotient[WIDTH-1]};
        quotient <= {quotient[WIDTH-2:0], 1'b0};
      end
    end
  end

endmodule
