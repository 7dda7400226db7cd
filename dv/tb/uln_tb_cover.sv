module uln_tb_cover #(
    parameter int unsigned ID_W = 4,
    parameter logic [15:0] READ_IDS = 16'h000F,
    parameter logic [15:0] WRITE_IDS = 16'h00F0,
    parameter int unsigned CODED_ID = 5,
    parameter bit ID_ORDER = 1
) (
    input logic clk,
    input logic rst_n,
    input logic [ID_W-1:0] arid,
    input logic arvalid,
    input logic arready,
    input logic [ID_W-1:0] rid,
    input logic [1:0] rresp,
    input logic rlast,
    input logic rvalid,
    input logic rready,
    input logic [ID_W-1:0] awid,
    input logic awvalid,
    input logic awready,
    input logic wlast,
    input logic wvalid,
    input logic wready,
    input logic [ID_W-1:0] bid,
    input logic [1:0] bresp,
    input logic bvalid,
    input logic bready
);

  logic r_beat;
  logic r_mid;
  logic [ID_W-1:0] r_mid_id;
  logic w_mid;
  logic [ID_W-1:0] w_ids[$];
  logic [ID_W-1:0] w_mid_id;
  logic [ID_W-1:0] ar_ids[$];
  logic r_out_of_order;

  assign r_beat = rvalid && rready;

  // read beats of one burst interleaved with another
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_mid <= 1'b0;
    end else if (r_beat) begin
      r_mid <= !rlast;
      r_mid_id <= rid;
    end
  end

  // a burst that ends ahead of an older one of another ID
  always_ff @(posedge clk) begin
    r_out_of_order <= 1'b0;
    if (!rst_n) begin
      ar_ids.delete();
    end else begin
      if (r_beat && rlast) begin
        for (int i = 0; i < ar_ids.size(); i++) begin
          if (ar_ids[i] == rid) begin
            r_out_of_order <= (i != 0);
            ar_ids.delete(i);
            break;
          end
        end
      end
      if (arvalid && arready) begin
        ar_ids.push_back(arid);
      end
    end
  end

  // write data between its first and last beat, with the ID of its address burst once known
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_mid <= 1'b0;
      w_ids.delete();
    end else begin
      if (awvalid && awready) begin
        w_ids.push_back(awid);
      end
      if (wvalid && wready) begin
        w_mid <= !wlast;
        if (wlast && w_ids.size() != 0) begin
          void'(w_ids.pop_front());
        end
      end
    end
  end

  assign w_mid_id = (w_ids.size() != 0) ? w_ids[0] : '1;

  // a master with one read ID keeps its bursts in order
  if (ID_ORDER) begin : g_order
    c_r_interleaved :
    cover property (@(posedge clk) disable iff (!rst_n) r_beat && r_mid && rid != r_mid_id);
    c_r_out_of_order :
    cover property (@(posedge clk) disable iff (!rst_n) r_out_of_order);
  end

  // error responses on every ID in use
  for (genvar id = 0; id < 16; id++) begin : g_id
    if (READ_IDS[id]) begin : g_read
      c_error :
      cover property (@(posedge clk) disable iff (!rst_n) r_beat && rresp[1] && rid == ID_W'(id));
    end
    if (WRITE_IDS[id]) begin : g_write
      c_error :
      cover property (@(posedge clk) disable iff (!rst_n)
          bvalid && bready && bresp[1] && bid == ID_W'(id));
    end
  end

  // reset with a write burst half done; the state still shows the burst at the first edge in reset
  c_reset_in_write :
  cover property (@(posedge clk) !rst_n && w_mid);
  if (WRITE_IDS[CODED_ID]) begin : g_coded
    c_reset_in_coded_write :
    cover property (@(posedge clk) !rst_n && w_mid && w_mid_id == ID_W'(CODED_ID));
  end

endmodule
