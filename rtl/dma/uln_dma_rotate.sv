module uln_dma_rotate
  import uln_pkg::*;
  import uln_dma_pkg::*;
#(
    parameter int unsigned SIDE_W = 1,
    parameter bit LEFT = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [AXI_DATA_W-1:0] in_data,
    input logic [LANE_W-1:0] in_shift,
    input logic [SIDE_W-1:0] in_side,
    output logic out_valid,
    output logic [AXI_DATA_W-1:0] out_data,
    output logic [SIDE_W-1:0] out_side
);

  localparam int unsigned COARSE_W = LANE_W - 3;

  function automatic logic [AXI_DATA_W-1:0] rotate_bytes(input logic [AXI_DATA_W-1:0] data,
                                                         input logic [LANE_W-1:0] bytes);
    logic [2*AXI_DATA_W-1:0] twice;
    twice = {data, data};
    if (LEFT) begin
      twice = twice << {bytes, 3'b000};
      return twice[2*AXI_DATA_W-1-:AXI_DATA_W];
    end
    twice = twice >> {bytes, 3'b000};
    return twice[AXI_DATA_W-1:0];
  endfunction

  // coarse step, whole 8-byte groups
  logic mid_valid;
  logic [AXI_DATA_W-1:0] mid_data;
  logic [2:0] mid_fine;
  logic [SIDE_W-1:0] mid_side;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mid_valid <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      mid_valid <= in_valid;
      out_valid <= mid_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      mid_data <= rotate_bytes(in_data, {in_shift[LANE_W-1-:COARSE_W], 3'b000});
      mid_fine <= in_shift[2:0];
      mid_side <= in_side;
    end
  end

  // fine step, 0 to 7 bytes
  always_ff @(posedge clk) begin
    if (mid_valid) begin
      out_data <= rotate_bytes(mid_data, LANE_W'(mid_fine));
      out_side <= mid_side;
    end
  end

endmodule
