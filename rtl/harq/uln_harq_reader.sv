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
  logic [HARQ_FMT_W-1:0] format;
  logic [LANE_COUNT_W-1:0] column_bytes;
  logic [LANE_COUNT_W-1:0] length;
  logic last_column;
  logic finish;
  logic request_take;

  // positions after the column being requested, so the next length is formed one step ahead
  logic signed [N_W:0] after;
  logic after_last;
  logic in_last;
  logic [LANE_COUNT_W-1:0] in_column_bytes;
  logic [LANE_COUNT_W-1:0] in_tail_bytes;

  assign in_ready = !active && !count_valid;
  assign req_len = DMA_LEN_W'(length);
  assign request_take = req_valid && req_ready;

  // a request once shown stays until taken, a killed slot gets no new one
  assign req_valid = active && (presented || !kill[req_slot]);
  assign finish = active && ((request_take && last_column) || (!presented && kill[req_slot]));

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

  // column lengths in bytes of the block's format
  assign in_last = (in_read.ncb <= N_W'(in_read.zc));
  assign after_last = (after <= (N_W + 1)'(zc));
  assign in_column_bytes = harq_column_bytes(in_read.format, LANE_COUNT_W'(in_read.zc));
  assign in_tail_bytes = harq_column_bytes(in_read.format, LANE_COUNT_W'(in_read.ncb));

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      req_addr <= in_read.region;
      req_slot <= in_read.slot;
      zc <= in_read.zc;
      format <= in_read.format;
      column_bytes <= in_column_bytes;
      length <= in_last ? in_tail_bytes : in_column_bytes;
      last_column <= in_last;
      after <= (N_W + 1)'(in_read.ncb) - (N_W + 1)'(in_read.zc);
      count <= '0;
    end else if (request_take) begin
      req_addr <= req_addr + AXI_ADDR_W'(column_bytes);
      length <= after_last ? harq_column_bytes(format, LANE_COUNT_W'(after)) : column_bytes;
      last_column <= after_last;
      after <= after - (N_W + 1)'(zc);
      count <= count + 1'b1;
    end
  end

endmodule
