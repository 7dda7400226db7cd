`default_nettype none

module uln_rr_cover
  import uln_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [MAX_JOB_SLOTS-1:0] kill,
    input logic cmd_fire,
    input logic [SLOT_W-1:0] cmd_slot,
    input logic done,
    input logic llr_beat,
    input logic [AXI_DATA_W-1:0] llr_data
);

  logic active;
  logic [SLOT_W-1:0] slot;
  logic saturated;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else if (cmd_fire) begin
      active <= 1'b1;
    end else if (done) begin
      active <= 1'b0;
    end
    if (cmd_fire) begin
      slot <= cmd_slot;
    end
  end

  always_comb begin
    saturated = 1'b1;
    for (int b = 0; b < int'(AXI_DATA_W / 8); b++) begin
      if (!(llr_data[8*b+:8] inside {8'h7F, 8'h81, 8'h80})) begin
        saturated = 1'b0;
      end
    end
  end

  // a beat of 64 saturated LLRs, -128 included
  c_llr_beat_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) llr_beat && saturated);

  // kill while the bank is filled
  c_kill_fill :
  cover property (@(posedge clk) disable iff (!rst_n) active && kill[slot]);

endmodule

`default_nettype wire
