module uln_harq_reader
  import uln_pkg::*;
  import uln_harq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    output logic in_ready,
    input harq_read_t in_read,

    // one read request per column
    output logic req_valid,
    input logic req_ready,
    output logic [AXI_ADDR_W-1:0] req_addr,
    output logic [DMA_LEN_W-1:0] req_len,
    output logic [SLOT_W-1:0] req_slot,

    // requests issued for the block
    output logic count_valid,
    input logic count_ready,
    output logic [COL_W-1:0] count,

    input logic [MAX_JOB_SLOTS-1:0] kill
);

  logic active;
  logic presented;
  logic [ZC_W-1:0] zc;
  logic [N_W-1:0] remaining;
  logic last_column;
  logic finish;

  assign in_ready = !active && !count_valid;
  assign last_column = (remaining <= N_W'(zc));
  assign req_len = last_column ? DMA_LEN_W'(remaining) : DMA_LEN_W'(zc);

  // a request once shown stays until taken, a killed slot gets no new one
  assign req_valid = active && (presented || !kill[req_slot]);
  assign finish = active && ((req_valid && req_ready && last_column) ||
                             (!presented && kill[req_slot]));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      presented <= 1'b0;
      count_valid <= 1'b0;
    end else begin
      presented <= req_valid && !req_ready;
      if (in_valid && in_ready) begin
        active <= 1'b1;
      end else if (finish) begin
        active <= 1'b0;
      end
      if (finish) begin
        count_valid <= 1'b1;
      end else if (count_ready) begin
        count_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      req_addr <= in_read.region;
      req_slot <= in_read.slot;
      zc <= in_read.zc;
      remaining <= in_read.ncb;
      count <= '0;
    end else if (req_valid && req_ready) begin
      req_addr <= req_addr + AXI_ADDR_W'(zc);
      remaining <= remaining - N_W'(zc);
      count <= count + 1'b1;
    end
  end

endmodule
