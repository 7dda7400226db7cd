module uln_queue_arb
  import uln_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_QUEUES-1:0] request,
    input logic [NUM_QUEUES-1:0] strict,
    input logic [7:0] weight[NUM_QUEUES],

    output logic grant_valid,
    output logic [QUEUE_W-1:0] grant_queue,
    input logic grant_take
);

  logic [NUM_QUEUES-1:0] strict_request;
  logic [NUM_QUEUES-1:0] weighted_request;
  logic [QUEUE_W-1:0] strict_pick;
  logic [QUEUE_W-1:0] next_pick;
  logic [NUM_QUEUES-1:0] rotated;
  logic [QUEUE_W-1:0] pointer;
  logic [7:0] used;
  logic [7:0] limit;
  logic stay;
  logic strict_grant;

  assign strict_request   = request & strict;
  assign weighted_request = request & ~strict;

  // strict queues, queue 0 first
  always_comb begin
    strict_pick = '0;
    for (int q = NUM_QUEUES - 1; q >= 0; q--) begin
      if (strict_request[q]) begin
        strict_pick = QUEUE_W'(q);
      end
    end
  end

  // next weighted queue after the pointer, wrapping back to the pointer last
  always_comb begin
    for (int i = 0; i < NUM_QUEUES; i++) begin
      rotated[i] = weighted_request[QUEUE_W'(pointer+QUEUE_W'(1)+QUEUE_W'(i))];
    end
    next_pick = pointer;
    for (int i = NUM_QUEUES - 1; i >= 0; i--) begin
      if (rotated[i]) begin
        next_pick = QUEUE_W'(pointer + QUEUE_W'(1) + QUEUE_W'(i));
      end
    end
  end

  // a weight of zero counts as one
  assign limit = (weight[pointer] == '0) ? 8'd1 : weight[pointer];
  assign stay = weighted_request[pointer] && (used < limit);
  assign strict_grant = |strict_request;

  assign grant_valid = |request;
  assign grant_queue = strict_grant ? strict_pick : (stay ? pointer : next_pick);

  // weighted round robin state moves on weighted grants only
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer <= '0;
      used <= '0;
    end else if (grant_take && !strict_grant && |weighted_request) begin
      if (stay) begin
        used <= used + 8'd1;
      end else begin
        pointer <= next_pick;
        used <= 8'd1;
      end
    end
  end

endmodule
