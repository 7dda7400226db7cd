`default_nettype none

interface uln_tb_axil_if (
    input logic clk
);
  import uln_pkg::*;

  logic rst_n;

  logic awvalid;
  logic awready;
  logic [AXIL_ADDR_W-1:0] awaddr;
  logic [2:0] awprot;
  logic wvalid;
  logic wready;
  logic [AXIL_DATA_W-1:0] wdata;
  logic [AXIL_DATA_W/8-1:0] wstrb;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [AXIL_ADDR_W-1:0] araddr;
  logic [2:0] arprot;
  logic rvalid;
  logic rready;
  logic [AXIL_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic irq;
endinterface

`default_nettype wire
