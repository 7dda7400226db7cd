module uln_enc_bank
  import uln_pkg::*;
#(
    parameter int unsigned LANES = 384
) (
    input logic clk,
    input logic rst_n,

    input logic load_wr_en,
    input logic load_wr_buf,
    input logic [COL_W-1:0] load_wr_col,
    input logic [LANES-1:0] load_wr_data,

    input logic enc_buf,
    input logic enc_rd_en,
    input logic [COL_W-1:0] enc_rd_col,
    output logic [LANES-1:0] enc_rd_data,
    input logic enc_wr_en,
    input logic [COL_W-1:0] enc_wr_col,
    input logic [LANES-1:0] enc_wr_data,

    input logic cw_rd_en,
    input logic cw_rd_buf,
    input logic [COL_W-1:0] cw_rd_col,
    output logic [LANES-1:0] cw_rd_data
);

  localparam int unsigned BUFFERS = 2;
  localparam int unsigned ADDR_W = $clog2(MAX_COLS);

  logic [BUFFERS-1:0][LANES-1:0] rd_data;
  logic enc_sel;
  logic cw_sel;
  logic cw_rd_q;

  for (genvar b = 0; b < BUFFERS; b++) begin : g_buf
    logic enc_owns;
    logic rd_en;
    logic [ADDR_W-1:0] rd_addr;
    logic wr_en;
    logic [ADDR_W-1:0] wr_addr;
    logic [LANES-1:0] wr_data;

    // the encoder and the loader never hold the same buffer, nor the encoder and the reader
    assign enc_owns = enc_buf == 1'(b);
    assign rd_en = (enc_rd_en && enc_owns) || (cw_rd_en && cw_rd_buf == 1'(b));
    assign rd_addr = ADDR_W'((enc_rd_en && enc_owns) ? enc_rd_col : cw_rd_col);
    assign wr_en = (enc_wr_en && enc_owns) || (load_wr_en && load_wr_buf == 1'(b));
    assign wr_addr = ADDR_W'((enc_wr_en && enc_owns) ? enc_wr_col : load_wr_col);
    assign wr_data = (enc_wr_en && enc_owns) ? enc_wr_data : load_wr_data;

    uln_ram_1r1w #(
        .WIDTH(LANES),
        .DEPTH(MAX_COLS)
    ) u_ram (
        .clk(clk),
        .rd_en(rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data[b]),
        .wr_en(wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data)
    );
  end

  // read data select
  always_ff @(posedge clk) begin
    if (enc_rd_en) begin
      enc_sel <= enc_buf;
    end
    if (cw_rd_en) begin
      cw_sel <= cw_rd_buf;
    end
  end

  assign enc_rd_data = rd_data[enc_sel];

  // reader output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cw_rd_q <= 1'b0;
    end else begin
      cw_rd_q <= cw_rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (cw_rd_q) begin
      cw_rd_data <= rd_data[cw_sel];
    end
  end

endmodule
