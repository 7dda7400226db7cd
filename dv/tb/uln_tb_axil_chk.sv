`default_nettype none

module uln_tb_axil_chk
  import uln_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic awvalid,
    input logic awready,
    input logic [AXIL_ADDR_W-1:0] awaddr,
    input logic [2:0] awprot,
    input logic wvalid,
    input logic wready,
    input logic [AXIL_DATA_W-1:0] wdata,
    input logic [AXIL_DATA_W/8-1:0] wstrb,
    input logic bvalid,
    input logic bready,
    input logic [1:0] bresp,
    input logic arvalid,
    input logic arready,
    input logic [AXIL_ADDR_W-1:0] araddr,
    input logic [2:0] arprot,
    input logic rvalid,
    input logic rready,
    input logic [AXIL_DATA_W-1:0] rdata,
    input logic [1:0] rresp,
    input logic irq
);

  // accepted requests not yet answered
  int unsigned writes_addressed;
  int unsigned writes_with_data;
  int unsigned reads_addressed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_addressed <= 0;
      writes_with_data <= 0;
      reads_addressed  <= 0;
    end else begin
      writes_addressed <= writes_addressed + 32'(awvalid && awready) - 32'(bvalid && bready);
      writes_with_data <= writes_with_data + 32'(wvalid && wready) - 32'(bvalid && bready);
      reads_addressed  <= reads_addressed + 32'(arvalid && arready) - 32'(rvalid && rready);
    end
  end

  // handshakes hold
  aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awaddr, awprot}
  ))
  else $error("axil: AW changed or dropped before awready");

  w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb}
  ))
  else $error("axil: W changed or dropped before wready");

  ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {araddr, arprot}
  ))
  else $error("axil: AR changed or dropped before arready");

  b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ))
  else $error("axil: B changed or dropped before bready");

  r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rdata, rresp}
  ))
  else $error("axil: R changed or dropped before rready");

  // responses
  b_okay :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> bresp == 2'b00)
  else $error("axil: write response %0d, every access is OKAY", bresp);

  r_okay :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> rresp == 2'b00)
  else $error("axil: read response %0d, every access is OKAY", rresp);

  b_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> writes_addressed != 0 &&
      writes_with_data != 0)
  else $error("axil: write response before both address and data were accepted");

  r_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> reads_addressed != 0)
  else $error("axil: read data before the address was accepted");

  // rst_n at the edge before, high before the first edge so that a random start is not taken for
  // a reset
  logic rst_n_before = 1'b1;

  always @(posedge clk) rst_n_before <= rst_n;

  // The ready and valid outputs are gated by rst_n, so nothing is accepted or answered in any reset
  // cycle, the first included. Responses and irq stay low from the first edge that samples the
  // reset through the first cycle with rst_n high, in which every request presented is taken.
  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !awready && !wready && !arready && !bvalid && !rvalid)
  else $error("axil: ready or response valid high while rst_n is low");

  quiet_after_reset :
  assert property (@(posedge clk) !rst_n_before |-> !bvalid && !rvalid && !irq)
  else $error("axil: response valid or irq high in reset or in the first cycle after it");

  first_cycle_taken :
  assert property (@(posedge clk) rst_n && !rst_n_before |-> (!awvalid || awready) &&
      (!wvalid || wready) && (!arvalid || arready))
  else
    $error(
        "axil: request not taken in the first cycle after reset (awready %0d wready %0d arready %0d)",
        awready,
        wready,
        arready
    );

  cover_write_read_same_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) awvalid && arvalid && awaddr == araddr);

endmodule

`default_nettype wire
