module uln_dma_client_arb #(
    parameter int unsigned NUM = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM-1:0] request,
    input logic enable,
    output logic [NUM-1:0] grant
);

  // requesters above the last winner go first
  logic [NUM-1:0] upper;
  logic [NUM-1:0] upper_request;
  logic [NUM-1:0] pick_upper;
  logic [NUM-1:0] pick_any;

  assign upper_request = request & upper;

  always_comb begin
    pick_upper = '0;
    pick_any   = '0;
    for (int i = NUM - 1; i >= 0; i--) begin
      if (upper_request[i]) begin
        pick_upper = '0;
        pick_upper[i] = 1'b1;
      end
      if (request[i]) begin
        pick_any = '0;
        pick_any[i] = 1'b1;
      end
    end
  end

  assign grant = !enable ? '0 : (upper_request != '0) ? pick_upper : pick_any;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      upper <= '1;
    end else if (grant != '0) begin
      for (int i = 0; i < NUM; i++) begin
        upper[i] <= 1'b0;
        for (int j = 0; j < i; j++) begin
          if (grant[j]) begin
            upper[i] <= 1'b1;
          end
        end
      end
    end
  end

endmodule
