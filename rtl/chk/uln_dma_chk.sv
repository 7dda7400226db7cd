`default_nettype none

module uln_dma_chk
  import uln_pkg::*;
#(
    parameter int unsigned NUM_RD = 4,
    parameter int unsigned NUM_WR = 4,
    parameter logic [NUM_RD-1:0] RD_BUSY_MASK = '1,
    parameter logic [NUM_WR-1:0] WR_BUSY_MASK = '1,
    parameter int unsigned MAX_OPEN = 64
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_RD-1:0] rd_req_valid,
    input logic [NUM_RD-1:0] rd_req_ready,
    input logic [NUM_RD-1:0][AXI_ADDR_W-1:0] rd_req_addr,
    input logic [NUM_RD-1:0][DMA_LEN_W-1:0] rd_req_len,
    input logic [NUM_RD-1:0][SLOT_W-1:0] rd_req_slot,
    input logic [NUM_RD-1:0] rd_rsp_valid,
    input logic [NUM_RD-1:0] rd_rsp_ready,
    input logic [NUM_RD-1:0][AXI_DATA_W-1:0] rd_rsp_data,
    input logic [NUM_RD-1:0][BEAT_COUNT_W-1:0] rd_rsp_count,
    input logic [NUM_RD-1:0] rd_rsp_last,
    input logic [NUM_RD-1:0] rd_rsp_error,

    input logic [NUM_WR-1:0] wr_req_valid,
    input logic [NUM_WR-1:0] wr_req_ready,
    input logic [NUM_WR-1:0][AXI_ADDR_W-1:0] wr_req_addr,
    input logic [NUM_WR-1:0][DMA_LEN_W-1:0] wr_req_len,
    input logic [NUM_WR-1:0][SLOT_W-1:0] wr_req_slot,
    input logic [NUM_WR-1:0] wr_dat_valid,
    input logic [NUM_WR-1:0] wr_dat_ready,
    input logic [NUM_WR-1:0][AXI_DATA_W-1:0] wr_dat_data,
    input logic [NUM_WR-1:0][BEAT_COUNT_W-1:0] wr_dat_count,
    input logic [NUM_WR-1:0] wr_dat_last,
    input logic [NUM_WR-1:0] wr_done_valid,
    input logic [NUM_WR-1:0] wr_done_error,

    input logic [MAX_JOB_SLOTS-1:0] slot_error,
    input logic [MAX_JOB_SLOTS-1:0] slot_busy,
    input logic idle,
    input logic [5:0] rd_outstanding,
    input logic [5:0] wr_outstanding
);

  localparam int unsigned RING_W = $clog2(MAX_OPEN);
  localparam int unsigned SLOT_OPEN_W = $clog2((NUM_RD + NUM_WR) * MAX_OPEN + 1);

  typedef struct packed {
    logic [DMA_LEN_W-1:0] len;
    logic [SLOT_W-1:0] slot;
  } open_t;

  // nothing offered or accepted in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      rd_req_ready == '0 && rd_rsp_valid == '0 && wr_req_ready == '0 && wr_dat_ready == '0 &&
      wr_done_valid == '0 && slot_error == '0);

  a_idle_means_nothing_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle |-> rd_outstanding == '0 && wr_outstanding == '0 && rd_rsp_valid == '0);

  a_outstanding_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_outstanding <= 6'd32 && wr_outstanding <= 6'd32);

  // requests each client has open, with the slot they count against
  logic [NUM_RD-1:0][MAX_JOB_SLOTS-1:0] rd_closing;
  logic [NUM_WR-1:0][MAX_JOB_SLOTS-1:0] wr_closing;
  logic [NUM_RD-1:0][MAX_JOB_SLOTS-1:0] rd_opening;
  logic [NUM_WR-1:0][MAX_JOB_SLOTS-1:0] wr_opening;

  for (genvar client = 0; client < NUM_RD; client++) begin : g_rd
    open_t ring[MAX_OPEN];
    logic [RING_W:0] pushed;
    logic [RING_W:0] popped;
    logic [DMA_LEN_W-1:0] delivered;
    open_t head;
    logic accept;
    logic take;
    logic [DMA_LEN_W-1:0] left;

    assign accept = rd_req_valid[client] && rd_req_ready[client];
    assign take   = rd_rsp_valid[client] && rd_rsp_ready[client];
    assign head   = ring[popped[RING_W-1:0]];
    assign left   = head.len - delivered;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pushed <= '0;
        popped <= '0;
        delivered <= '0;
      end else begin
        if (accept) begin
          ring[pushed[RING_W-1:0]] <= '{len: rd_req_len[client], slot: rd_req_slot[client]};
          pushed <= pushed + 1'b1;
        end
        if (take) begin
          delivered <= rd_rsp_last[client] ? '0 : delivered + DMA_LEN_W'(rd_rsp_count[client]);
          if (rd_rsp_last[client]) begin
            popped <= popped + 1'b1;
          end
        end
      end
    end

    always_comb begin
      rd_opening[client] = '0;
      rd_closing[client] = '0;
      if (accept && RD_BUSY_MASK[client]) begin
        rd_opening[client][rd_req_slot[client]] = 1'b1;
      end
      if (take && rd_rsp_last[client] && RD_BUSY_MASK[client]) begin
        rd_closing[client][head.slot] = 1'b1;
      end
    end

    a_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_req_valid[client] && !rd_req_ready[client] |=> rd_req_valid[client] &&
        $stable(
        {rd_req_addr[client], rd_req_len[client], rd_req_slot[client]}
    ));

    a_req_len :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_req_valid[client] |-> rd_req_len[client] != '0);

    a_rsp_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_rsp_valid[client] && !rd_rsp_ready[client] |=> rd_rsp_valid[client] &&
        $stable(
        {rd_rsp_data[client], rd_rsp_count[client], rd_rsp_last[client], rd_rsp_error[client]}
    ));

    a_rsp_has_request :
    assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_valid[client] |-> pushed != popped);

    // exactly len bytes per request, 64 per beat except the last
    a_rsp_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_rsp_valid[client] |->
        (left > DMA_LEN_W'(AXI_BYTES)) ?
            (!rd_rsp_last[client] && int'(rd_rsp_count[client]) == AXI_BYTES) :
            (rd_rsp_last[client] && DMA_LEN_W'(rd_rsp_count[client]) == left))
    else
      $error(
          "read client %0d: rsp_count %0d rsp_last %0b with %0d bytes left",
          client,
          rd_rsp_count[client],
          rd_rsp_last[client],
          left
      );

    a_open_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        (pushed - popped) < (RING_W + 1)'(MAX_OPEN));
  end

  for (genvar client = 0; client < NUM_WR; client++) begin : g_wr
    open_t ring[MAX_OPEN];
    logic [RING_W:0] pushed;
    logic [RING_W:0] data_done;
    logic [RING_W:0] popped;
    logic [DMA_LEN_W-1:0] sent;
    logic accept;
    logic take;
    logic [DMA_LEN_W-1:0] left;

    assign accept = wr_req_valid[client] && wr_req_ready[client];
    assign take   = wr_dat_valid[client] && wr_dat_ready[client];
    assign left   = ring[data_done[RING_W-1:0]].len - sent;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pushed <= '0;
        data_done <= '0;
        popped <= '0;
        sent <= '0;
      end else begin
        if (accept) begin
          ring[pushed[RING_W-1:0]] <= '{len: wr_req_len[client], slot: wr_req_slot[client]};
          pushed <= pushed + 1'b1;
        end
        if (take) begin
          sent <= wr_dat_last[client] ? '0 : sent + DMA_LEN_W'(wr_dat_count[client]);
          if (wr_dat_last[client]) begin
            data_done <= data_done + 1'b1;
          end
        end
        if (wr_done_valid[client]) begin
          popped <= popped + 1'b1;
        end
      end
    end

    always_comb begin
      wr_opening[client] = '0;
      wr_closing[client] = '0;
      if (accept && WR_BUSY_MASK[client]) begin
        wr_opening[client][wr_req_slot[client]] = 1'b1;
      end
      if (wr_done_valid[client] && WR_BUSY_MASK[client]) begin
        wr_closing[client][ring[popped[RING_W-1:0]].slot] = 1'b1;
      end
    end

    a_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_req_valid[client] && !wr_req_ready[client] |=> wr_req_valid[client] &&
        $stable(
        {wr_req_addr[client], wr_req_len[client], wr_req_slot[client]}
    ));

    a_req_len :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_req_valid[client] |-> wr_req_len[client] != '0);

    a_dat_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_dat_valid[client] && !wr_dat_ready[client] |=> wr_dat_valid[client] &&
        $stable(
        {wr_dat_data[client], wr_dat_count[client], wr_dat_last[client]}
    ));

    // the client sends exactly len bytes, 64 per beat except the last
    a_dat_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        take && pushed != data_done |->
        (left > DMA_LEN_W'(AXI_BYTES)) ?
            (!wr_dat_last[client] && int'(wr_dat_count[client]) == AXI_BYTES) :
            (wr_dat_last[client] && DMA_LEN_W'(wr_dat_count[client]) == left))
    else
      $error(
          "write client %0d: dat_count %0d dat_last %0b with %0d bytes left",
          client,
          wr_dat_count[client],
          wr_dat_last[client],
          left
      );

    a_dat_after_request :
    assert property (@(posedge clk) disable iff (!rst_n) take |-> pushed != data_done);

    a_done_after_data :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_done_valid[client] |-> data_done != popped);

    a_done_error_only_with_done :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_done_error[client] |-> wr_done_valid[client]);

    a_open_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        (pushed - popped) < (RING_W + 1)'(MAX_OPEN));
  end

  // slot_busy follows the open requests of the counted clients
  logic [SLOT_OPEN_W-1:0] slot_open[MAX_JOB_SLOTS];
  logic [MAX_JOB_SLOTS-1:0] expect_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < MAX_JOB_SLOTS; slot++) begin
        slot_open[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < MAX_JOB_SLOTS; slot++) begin
        automatic logic [SLOT_OPEN_W-1:0] next = slot_open[slot];
        for (int client = 0; client < NUM_RD; client++) begin
          next = next + SLOT_OPEN_W'(rd_opening[client][slot]) -
              SLOT_OPEN_W'(rd_closing[client][slot]);
        end
        for (int client = 0; client < NUM_WR; client++) begin
          next = next + SLOT_OPEN_W'(wr_opening[client][slot]) -
              SLOT_OPEN_W'(wr_closing[client][slot]);
        end
        slot_open[slot] <= next;
      end
    end
  end

  // a write counts as finished in the cycle its done pulse is seen
  always_comb begin
    for (int slot = 0; slot < MAX_JOB_SLOTS; slot++) begin
      automatic logic [SLOT_OPEN_W-1:0] open_now = slot_open[slot];
      for (int client = 0; client < NUM_WR; client++) begin
        open_now = open_now - SLOT_OPEN_W'(wr_closing[client][slot]);
      end
      expect_busy[slot] = (open_now != '0);
    end
  end

  a_slot_busy :
  assert property (@(posedge clk) disable iff (!rst_n) slot_busy == expect_busy);

endmodule

`default_nettype wire
