module uln_skid #(
    parameter int unsigned WIDTH = 32
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    output logic in_ready,
    input logic [WIDTH-1:0] in_data,
    output logic out_valid,
    input logic out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic skid_valid;
  logic [WIDTH-1:0] skid_data;

  // ready is a register, so the upstream path ends here
  assign in_ready = !skid_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      skid_valid <= 1'b0;
    end else begin
      if (out_valid && !out_ready && in_valid && in_ready) begin
        skid_valid <= 1'b1;
      end else if (out_ready) begin
        skid_valid <= 1'b0;
      end
      if (!out_valid || out_ready) begin
        out_valid <= in_valid || skid_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_ready && out_valid && !out_ready) begin
      skid_data <= in_data;
    end
    if (!out_valid || out_ready) begin
      out_data <= skid_valid ? skid_data : in_data;
    end
  end

endmodule
