`default_nettype none

module uln_tb_cover #(
    parameter int unsigned ID_W = 4,
    parameter logic [15:0] READ_IDS = 16'h000F,
    parameter logic [15:0] WRITE_IDS = 16'h00F0,
    parameter int unsigned CODED_ID = 5,
    parameter int unsigned RECORD_ID = 7,
    parameter bit RECORDS = 1,
    parameter int unsigned STRB_W = 64,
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
    input logic [STRB_W-1:0] wstrb,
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

  always_comb w_mid_id = (w_ids.size() != 0) ? w_ids[0] : '1;

  // a master with one read ID keeps its bursts in order
  if (ID_ORDER) begin : g_order
    c_r_interleaved :
    cover property (@(posedge clk) disable iff (!rst_n) r_beat && r_mid && rid != r_mid_id);
    c_r_out_of_order :
    cover property (@(posedge clk) disable iff (!rst_n) r_out_of_order);
  end

  // error responses on every ID in use, written out because Verilator merges the points of a
  // generate loop into one
  logic [15:0] read_error;
  logic [15:0] write_error;

  always_comb begin
    read_error  = '0;
    write_error = '0;
    if (r_beat && rresp[1]) begin
      read_error[rid] = 1'b1;
    end
    if (bvalid && bready && bresp[1]) begin
      write_error[bid] = 1'b1;
    end
  end

  if ((READ_IDS | WRITE_IDS) >> 8 != '0) begin : g_ids_unlisted
    $error("uln_tb_cover lists error points for IDs 0 to 7 only");
  end
  if (READ_IDS[0]) begin : g_read0
    c_error :
    cover property (@(posedge clk) disable iff (!rst_n) read_error[0]);
  end
  if (READ_IDS[1]) begin : g_read1
    c_error :
    cover property (@(posedge clk) disable iff (!rst_n) read_error[1]);
  end
  if (READ_IDS[2]) begin : g_read2
    c_error :
    cover property (@(posedge clk) disable iff (!rst_n) read_error[2]);
  end
  if (READ_IDS[3]) begin : g_read3
    c_error :
    cover property (@(posedge clk) disable iff (!rst_n) read_error[3]);
  end
  if (READ_IDS[4]) begin : g_read4
    c_error :
    cover property (@(posedge clk) disable iff (!rst_n) read_error[4]);
  end
  if (READ_IDS[5]) begin : g_read5
    c_error :
    cover property (@(posedge clk) disable iff (!rst_n) read_error[5]);
  end
  if (READ_IDS[6]) begin : g_read6
    c_error :
    cover property (@(posedge clk) disable iff (!rst_n) read_error[6]);
  end
  if (READ_IDS[7]) begin : g_read7
    c_error :
    cover property (@(posedge clk) disable iff (!rst_n) read_error[7]);
  end
  if (WRITE_IDS[0]) begin : g_write0
    c_error :
    cover property (@(posedge clk) disable iff (!rst_n) write_error[0]);
  end
  if (WRITE_IDS[1]) begin : g_write1
    c_error :
    cover property (@(posedge clk) disable iff (!rst_n) write_error[1]);
  end
  if (WRITE_IDS[2]) begin : g_write2
    c_error :
    cover property (@(posedge clk) disable iff (!rst_n) write_error[2]);
  end
  if (WRITE_IDS[3]) begin : g_write3
    c_error :
    cover property (@(posedge clk) disable iff (!rst_n) write_error[3]);
  end
  if (WRITE_IDS[4]) begin : g_write4
    c_error :
    cover property (@(posedge clk) disable iff (!rst_n) write_error[4]);
  end
  if (WRITE_IDS[5]) begin : g_write5
    c_error :
    cover property (@(posedge clk) disable iff (!rst_n) write_error[5]);
  end
  if (WRITE_IDS[6]) begin : g_write6
    c_error :
    cover property (@(posedge clk) disable iff (!rst_n) write_error[6]);
  end
  if (WRITE_IDS[7]) begin : g_write7
    c_error :
    cover property (@(posedge clk) disable iff (!rst_n) write_error[7]);
  end

  // reset with a write burst half done; the state still shows the burst at the first edge in reset
  c_reset_in_write :
  cover property (@(posedge clk) !rst_n && w_mid);
  if (WRITE_IDS[CODED_ID]) begin : g_coded
    c_reset_in_coded_write :
    cover property (@(posedge clk) !rst_n && w_mid && w_mid_id == ID_W'(CODED_ID));

    // the last beat of a coded write that ends inside its 64-byte word
    c_coded_end_partial :
    cover property (@(posedge clk) disable iff (!rst_n)
        wvalid && wready && wlast && !wstrb[STRB_W-1] && wstrb != '0 && w_mid_id == ID_W'(CODED_ID));
  end

  // the first completion record after a reset that found a burst open
  if (RECORDS) begin : g_records
    // start values keep the power-on reset from counting as a reset in traffic
    logic rst_before = 1'b0;
    int unsigned open_bursts = 0;
    logic busy_reset = 1'b0;
    logic record_seen = 1'b0;

    always_ff @(posedge clk) begin
      rst_before <= rst_n;
      if (!rst_n) begin
        open_bursts <= 0;
        record_seen <= 1'b0;
        if (rst_before) begin
          busy_reset <= open_bursts != 0;
        end
      end else begin
        open_bursts <= open_bursts + ((arvalid && arready) ? 1 : 0) + ((awvalid && awready) ? 1 : 0) -
            ((r_beat && rlast) ? 1 : 0) - ((bvalid && bready) ? 1 : 0);
        if (bvalid && bready && bid == ID_W'(RECORD_ID)) begin
          record_seen <= 1'b1;
        end
      end
    end

    c_first_record_after_busy_reset :
    cover property (@(posedge clk) disable iff (!rst_n)
        bvalid && bready && bid == ID_W'(RECORD_ID) && busy_reset && !record_seen);
  end

endmodule

`default_nettype wire
