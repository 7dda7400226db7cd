module uln_seg_mul #(
    parameter int unsigned A_W = 32,
    parameter int unsigned B_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic active,
    input logic cancel,
    input logic [A_W-1:0] a_init,
    input logic [B_W-1:0] b_init,
    output logic done,
    output logic [A_W-1:0] product
);

  logic busy;
  logic [A_W-1:0] acc;
  logic [A_W-1:0] a;
  logic [B_W-1:0] b;

  assign done = busy && (b == '0);
  assign product = acc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
    end else begin
      busy <= active && !done && !cancel;
    end
  end

  // one multiplier bit per cycle
  always_ff @(posedge clk) begin
    if (active && !busy) begin
      acc <= '0;
      a   <= a_init;
      b   <= b_init;
    end else if (busy) begin
      if (b[0]) begin
        acc <= acc + a;
      end
      a <= {a[A_W-2:0], 1'b0};
      b <= b >> 1;
    end
  end

endmodule
