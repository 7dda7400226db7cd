module uln_harq_region
  import uln_pkg::*;
  import uln_harq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    output logic in_ready,
    input harq_block_t in_block,

    output logic out_valid,
    input logic out_ready,
    output harq_pass_t out_pass,

    input logic [AXI_ADDR_W-1:0] harq_base,
    input logic [31:0] harq_stride
);

  localparam int unsigned SIZE_W = N_W + BLOCK_W;

  typedef enum logic [1:0] {
    REGION_IDLE,
    REGION_MULTIPLY,
    REGION_SUM,
    REGION_OUT
  } region_state_e;

  region_state_e state;
  logic [HARQ_PID_W-1:0] pid_bits;
  logic [BLOCK_W-1:0] block_bits;
  logic [AXI_ADDR_W-1:0] stride_step;
  logic [SIZE_W-1:0] size_step;
  logic [AXI_ADDR_W-1:0] pid_sum;
  logic [SIZE_W-1:0] size_sum;
  logic base_added;

  assign in_ready  = (state == REGION_IDLE);
  assign out_valid = (state == REGION_OUT);

  // p * HARQ_STRIDE and r * S by shift and add, one bit of each per cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= REGION_IDLE;
      base_added <= 1'b0;
    end else begin
      case (state)
        REGION_IDLE: begin
          if (in_valid) begin
            state <= in_block.harq ? REGION_MULTIPLY : REGION_OUT;
          end
        end
        REGION_MULTIPLY: begin
          if ((pid_bits == '0) && (block_bits == '0)) begin
            state <= REGION_SUM;
            base_added <= 1'b0;
          end
        end
        REGION_SUM: begin
          base_added <= 1'b1;
          if (base_added) begin
            state <= REGION_OUT;
          end
        end
        REGION_OUT: begin
          if (out_ready) begin
            state <= REGION_IDLE;
          end
        end
        default: state <= REGION_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    case (state)
      REGION_IDLE: begin
        out_pass.info <= in_block;
        out_pass.region <= '0;
        pid_bits <= in_block.pid;
        block_bits <= in_block.block;
        stride_step <= AXI_ADDR_W'(harq_stride);
        size_step <= SIZE_W'(in_block.block_bytes);
        pid_sum <= '0;
        size_sum <= '0;
      end
      REGION_MULTIPLY: begin
        if (pid_bits[0]) begin
          pid_sum <= pid_sum + stride_step;
        end
        if (block_bits[0]) begin
          size_sum <= size_sum + size_step;
        end
        pid_bits <= pid_bits >> 1;
        block_bits <= block_bits >> 1;
        stride_step <= stride_step << 1;
        size_step <= size_step << 1;
      end
      REGION_SUM: begin
        if (!base_added) begin
          pid_sum <= pid_sum + AXI_ADDR_W'(size_sum);
        end else begin
          out_pass.region <= harq_base + pid_sum;
        end
      end
      default: begin
      end
    endcase
  end

endmodule
