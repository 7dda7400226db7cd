`default_nettype none

module uln_enc_out_cover
  import uln_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [MAX_JOB_SLOTS-1:0] kill,
    input logic req_valid,
    input logic req_ready,
    input logic [SLOT_W-1:0] req_slot,
    input logic dat_valid,
    input logic dat_ready,
    input logic dat_last
);

  // a coded-write request is open from its valid to the last data beat it was granted
  logic data_open;
  logic [SLOT_W-1:0] open_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_open <= 1'b0;
    end else if (req_valid && req_ready) begin
      data_open <= 1'b1;
    end else if (dat_valid && dat_ready && dat_last) begin
      data_open <= 1'b0;
    end
    if (req_valid && req_ready) begin
      open_slot <= req_slot;
    end
  end

  // kill while coded bits are written
  c_kill_coded_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      (req_valid && kill[req_slot]) || (data_open && kill[open_slot]));

endmodule

`default_nettype wire
