`default_nettype none

module uln_tb_axi_chk
  import uln_pkg::*;
#(
    parameter string NAME = "data",
    parameter logic [15:0] READ_IDS = 16'h000F,
    parameter logic [15:0] WRITE_IDS = 16'h00F0,
    parameter int unsigned MAX_OPEN = 32
) (
    input logic clk,
    input logic rst_n,
    input logic [AXI_ID_W-1:0] awid,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic [7:0] awlen,
    input logic [2:0] awsize,
    input logic [1:0] awburst,
    input logic [3:0] awcache,
    input logic [2:0] awprot,
    input logic awvalid,
    input logic awready,
    input logic [AXI_DATA_W-1:0] wdata,
    input logic [AXI_BYTES-1:0] wstrb,
    input logic wlast,
    input logic wvalid,
    input logic wready,
    input logic [AXI_ID_W-1:0] bid,
    input logic [1:0] bresp,
    input logic bvalid,
    input logic bready,
    input logic [AXI_ID_W-1:0] arid,
    input logic [AXI_ADDR_W-1:0] araddr,
    input logic [7:0] arlen,
    input logic [2:0] arsize,
    input logic [1:0] arburst,
    input logic [3:0] arcache,
    input logic [2:0] arprot,
    input logic arvalid,
    input logic arready,
    input logic [AXI_ID_W-1:0] rid,
    input logic [AXI_DATA_W-1:0] rdata,
    input logic [1:0] rresp,
    input logic rlast,
    input logic rvalid,
    input logic rready
);

  localparam int unsigned IDS = 1 << AXI_ID_W;
  localparam logic [1:0] INCR = 2'b01;
  localparam logic [2:0] BEAT_SIZE = 3'd6;
  localparam logic [3:0] CACHE = 4'b0011;

  // bookkeeping
  int unsigned reads_open;
  int unsigned writes_open;
  int unsigned reads_by_id[IDS];
  int unsigned responses_due[IDS];
  int unsigned write_beat;
  int unsigned data_ahead;
  logic write_length_error;

  typedef struct {
    int unsigned id;
    int unsigned beats;
  } address_t;

  address_t addresses[$];
  int unsigned data_lengths[$];

  wire aw_fire = awvalid && awready;
  wire w_fire = wvalid && wready;
  wire b_fire = bvalid && bready;
  wire ar_fire = arvalid && arready;
  wire r_fire = rvalid && rready;

  // write data bursts pair with address bursts in order, whichever arrives first
  always @(posedge clk) begin
    if (!rst_n) begin
      reads_open  <= 0;
      writes_open <= 0;
      foreach (reads_by_id[i]) reads_by_id[i] <= 0;
      foreach (responses_due[i]) responses_due[i] <= 0;
      write_beat <= 0;
      data_ahead <= 0;
      write_length_error <= 1'b0;
      addresses.delete();
      data_lengths.delete();
    end else begin
      automatic int unsigned reads_next[IDS] = reads_by_id;
      automatic int unsigned due_next  [IDS] = responses_due;
      reads_open  <= reads_open + 32'(ar_fire) - 32'(r_fire && rlast);
      writes_open <= writes_open + 32'(aw_fire) - 32'(b_fire);
      if (ar_fire) reads_next[arid]++;
      if (r_fire && rlast) reads_next[rid]--;
      if (b_fire) due_next[bid]--;
      if (aw_fire) addresses.push_back('{id: int'(awid), beats: int'(awlen) + 1});
      if (w_fire) begin
        write_beat <= wlast ? 0 : write_beat + 1;
        if (wlast) data_lengths.push_back(write_beat + 1);
      end
      while (addresses.size() != 0 && data_lengths.size() != 0) begin
        automatic address_t address = addresses.pop_front();
        if (address.beats != data_lengths.pop_front()) write_length_error <= 1'b1;
        due_next[address.id]++;
      end
      data_ahead <= data_lengths.size();
      reads_by_id <= reads_next;
      responses_due <= due_next;
    end
  end

  // handshakes hold
  aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst, awcache, awprot}
  ))
  else $error("%s: AW changed or dropped before awready", NAME);

  w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else $error("%s: W changed or dropped before wready", NAME);

  ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst, arcache, arprot}
  ))
  else $error("%s: AR changed or dropped before arready", NAME);

  r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ))
  else $error("%s: R changed or dropped before rready", NAME);

  b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ))
  else $error("%s: B changed or dropped before bready", NAME);

  // burst form
  aw_form :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awburst == INCR &&
      awsize == BEAT_SIZE && awlen < 8'd64 && awaddr[5:0] == 6'd0 && awcache == CACHE &&
      awprot == 3'd0)
  else
    $error(
        "%s: AW burst %0d size %0d len %0d addr 0x%0h cache %0d prot %0d breaks the rules",
        NAME,
        awburst,
        awsize,
        awlen,
        awaddr,
        awcache,
        awprot
    );

  ar_form :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> arburst == INCR &&
      arsize == BEAT_SIZE && arlen < 8'd64 && araddr[5:0] == 6'd0 && arcache == CACHE &&
      arprot == 3'd0)
  else
    $error(
        "%s: AR burst %0d size %0d len %0d addr 0x%0h cache %0d prot %0d breaks the rules",
        NAME,
        arburst,
        arsize,
        arlen,
        araddr,
        arcache,
        arprot
    );

  aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |->
      13'(awaddr[11:0]) + 13'((awlen + 9'd1) * 64) <= 13'd4096)
  else $error("%s: write burst at 0x%0h, %0d beats, crosses 4 KB", NAME, awaddr, awlen + 1);

  ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |->
      13'(araddr[11:0]) + 13'((arlen + 9'd1) * 64) <= 13'd4096)
  else $error("%s: read burst at 0x%0h, %0d beats, crosses 4 KB", NAME, araddr, arlen + 1);

  aw_client :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> WRITE_IDS[awid])
  else $error("%s: write burst with ID %0d, which no writing client owns", NAME, awid);

  ar_client :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> READ_IDS[arid])
  else $error("%s: read burst with ID %0d, which no reading client owns", NAME, arid);

  // outstanding bursts
  reads_limit :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open <= MAX_OPEN)
  else $error("%s: %0d read bursts outstanding", NAME, reads_open);

  writes_limit :
  assert property (@(posedge clk) disable iff (!rst_n) writes_open <= MAX_OPEN)
  else $error("%s: %0d write bursts outstanding", NAME, writes_open);

  write_lengths :
  assert property (@(posedge clk) disable iff (!rst_n) !write_length_error)
  else $error("%s: a write data burst does not match its address burst length", NAME);

  r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> reads_by_id[rid] != 0)
  else $error("%s: read data for ID %0d with no burst open", NAME, rid);

  b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> responses_due[bid] != 0)
  else $error("%s: write response for ID %0d before its data was sent", NAME, bid);

  // nothing is offered from the cycle after reset is sampled
  quiet_in_reset :
  assert property (@(posedge clk) !$past(rst_n) |-> !awvalid && !wvalid && !arvalid)
  else $error("%s: master valid high while in reset", NAME);

  // No channel completes a transfer at an edge that follows one where rst_n was sampled low. The
  // memory model stands for the interconnect port, which is reset with the same rst_n, so the R and
  // B checks hold the testbench to that. rst_n_before is high before the first edge so that a
  // random start is not taken for a reset.
  logic rst_n_before = 1'b1;

  always @(posedge clk) rst_n_before <= rst_n;

  no_transfer_in_reset :
  assert property (@(posedge clk) !rst_n_before |-> !aw_fire && !w_fire && !ar_fire && !r_fire &&
      !b_fire)
  else
    $error(
        "%s: transfer in reset or in the first cycle after it (aw %0d w %0d ar %0d r %0d b %0d)",
        NAME,
        aw_fire,
        w_fire,
        ar_fire,
        r_fire,
        b_fire
    );

  // coverage
  cover_write_before_address :
  cover property (@(posedge clk) disable iff (!rst_n) data_ahead != 0);
  cover_open_reads :
  cover property (@(posedge clk) disable iff (!rst_n) reads_open >= 8);
  cover_open_writes :
  cover property (@(posedge clk) disable iff (!rst_n) writes_open >= 4);

endmodule

`default_nettype wire
