`default_nettype none

module uln_axi_chk #(
    parameter int unsigned ID_W = 4,
    parameter int unsigned ADDR_W = 48,
    parameter int unsigned DATA_W = 512,
    parameter int unsigned MAX_BEATS = 64,
    parameter int unsigned MAX_OUTSTANDING = 32,
    parameter logic [3:0] CACHE = 4'b0011,
    parameter logic [2:0] PROT = 3'b000
) (
    input logic clk,
    input logic rst_n,

    input logic [ID_W-1:0] awid,
    input logic [ADDR_W-1:0] awaddr,
    input logic [7:0] awlen,
    input logic [2:0] awsize,
    input logic [1:0] awburst,
    input logic [3:0] awcache,
    input logic [2:0] awprot,
    input logic awvalid,
    input logic awready,

    input logic [DATA_W-1:0] wdata,
    input logic [DATA_W/8-1:0] wstrb,
    input logic wlast,
    input logic wvalid,
    input logic wready,

    input logic [ID_W-1:0] bid,
    input logic [1:0] bresp,
    input logic bvalid,
    input logic bready,

    input logic [ID_W-1:0] arid,
    input logic [ADDR_W-1:0] araddr,
    input logic [7:0] arlen,
    input logic [2:0] arsize,
    input logic [1:0] arburst,
    input logic [3:0] arcache,
    input logic [2:0] arprot,
    input logic arvalid,
    input logic arready,

    input logic [ID_W-1:0] rid,
    input logic [DATA_W-1:0] rdata,
    input logic [1:0] rresp,
    input logic rlast,
    input logic rvalid,
    input logic rready
);

  localparam int unsigned BYTES = DATA_W / 8;
  localparam int unsigned LANE_W = $clog2(BYTES);
  localparam int unsigned IDS = 1 << ID_W;
  localparam int unsigned COUNT_W = $clog2(MAX_OUTSTANDING + 2);
  localparam int unsigned RING = 2 * MAX_OUTSTANDING;
  localparam int unsigned RING_W = $clog2(RING);
  localparam logic [1:0] INCR = 2'b01;

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;

  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = bvalid && bready;
  assign ar_fire = arvalid && arready;
  assign r_fire  = rvalid && rready;

  // nothing offered or accepted in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !awvalid && !wvalid && !arvalid && !rready && !bready);

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awvalid, wvalid, arvalid, rready, bready}
  ));

  // master holds valid and payload until ready
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst, awcache, awprot}
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ));

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst, arcache, arprot}
  ));

  // slave side
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ));

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ));

  // burst shape
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> awburst == INCR && awsize == 3'(LANE_W) && awaddr[LANE_W-1:0] == '0 &&
      int'(awlen) < MAX_BEATS && awcache == CACHE && awprot == PROT);

  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> arburst == INCR && arsize == 3'(LANE_W) && araddr[LANE_W-1:0] == '0 &&
      int'(arlen) < MAX_BEATS && arcache == CACHE && arprot == PROT);

  a_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> int'(awaddr[11:0]) + (int'(awlen) + 1) * BYTES <= 4096);

  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> int'(araddr[11:0]) + (int'(arlen) + 1) * BYTES <= 4096);

  // write bursts and data bursts pair up in order, whichever comes first
  logic [7:0] aw_ring[RING];
  logic [7:0] w_ring[RING];
  logic [RING_W:0] aw_pushed;
  logic [RING_W:0] w_pushed;
  logic [RING_W:0] compared;
  logic [7:0] w_beat;
  logic pair_valid;

  assign pair_valid = (aw_pushed != compared) && (w_pushed != compared);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_pushed <= '0;
      w_pushed <= '0;
      compared <= '0;
      w_beat <= '0;
    end else begin
      if (aw_fire) begin
        aw_ring[aw_pushed[RING_W-1:0]] <= awlen;
        aw_pushed <= aw_pushed + 1'b1;
      end
      if (w_fire) begin
        w_beat <= wlast ? '0 : w_beat + 1'b1;
        if (wlast) begin
          w_ring[w_pushed[RING_W-1:0]] <= w_beat;
          w_pushed <= w_pushed + 1'b1;
        end
      end
      if (pair_valid) begin
        compared <= compared + 1'b1;
      end
    end
  end

  a_wlast_matches_awlen :
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_valid |-> aw_ring[compared[RING_W-1:0]] == w_ring[compared[RING_W-1:0]]);

  a_w_burst_length :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> int'(w_beat) < MAX_BEATS);

  // outstanding bursts per direction and per ID
  logic [COUNT_W-1:0] aw_open;
  logic [COUNT_W-1:0] ar_open;
  logic [COUNT_W-1:0] aw_open_id[IDS];
  logic [RING_W:0] b_done;
  logic [7:0] ar_ring[IDS][MAX_OUTSTANDING];
  logic [$clog2(MAX_OUTSTANDING)-1:0] ar_tail[IDS];
  logic [$clog2(MAX_OUTSTANDING)-1:0] ar_head[IDS];
  logic [COUNT_W-1:0] ar_open_id[IDS];
  logic [7:0] r_beat[IDS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open <= '0;
      ar_open <= '0;
      b_done  <= '0;
      for (int id = 0; id < IDS; id++) begin
        aw_open_id[id] <= '0;
        ar_open_id[id] <= '0;
        ar_tail[id] <= '0;
        ar_head[id] <= '0;
        r_beat[id] <= '0;
      end
    end else begin
      aw_open <= aw_open + COUNT_W'(aw_fire) - COUNT_W'(b_fire);
      ar_open <= ar_open + COUNT_W'(ar_fire) - COUNT_W'(r_fire && rlast);
      if (b_fire) begin
        b_done <= b_done + 1'b1;
      end
      for (int id = 0; id < IDS; id++) begin
        aw_open_id[id] <= aw_open_id[id] + COUNT_W'(aw_fire && awid == ID_W'(id)) -
            COUNT_W'(b_fire && bid == ID_W'(id));
        ar_open_id[id] <= ar_open_id[id] + COUNT_W'(ar_fire && arid == ID_W'(id)) -
            COUNT_W'(r_fire && rlast && rid == ID_W'(id));
      end
      if (ar_fire) begin
        ar_ring[arid][ar_tail[arid]] <= arlen;
        ar_tail[arid] <= ar_tail[arid] + 1'b1;
      end
      if (r_fire) begin
        r_beat[rid] <= rlast ? '0 : r_beat[rid] + 1'b1;
        if (rlast) begin
          ar_head[rid] <= ar_head[rid] + 1'b1;
        end
      end
    end
  end

  a_aw_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) int'(aw_open) <= MAX_OUTSTANDING);

  a_ar_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) int'(ar_open) <= MAX_OUTSTANDING);

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      bvalid |-> aw_open_id[bid] != '0 && w_pushed != b_done);

  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> ar_open_id[rid] != '0);

  a_rlast_matches_arlen :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_fire |-> rlast == (r_beat[rid] == ar_ring[rid][ar_head[rid]]));

endmodule

`default_nettype wire
