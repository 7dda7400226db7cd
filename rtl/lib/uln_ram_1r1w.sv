module uln_ram_1r1w #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    parameter  bit          WR_REG = 1'b0,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    // only the registered write controls are reset, so without WR_REG this input may stay open
    /* verilator lint_off UNUSEDSIGNAL */
    input logic rst_n = 1'b1,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic rd_en,
    input logic [ADDR_W-1:0] rd_addr,
    output logic [WIDTH-1:0] rd_data,
    input logic wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic [WIDTH-1:0] wr_data
);

`ifdef SYNTHESIS
  localparam bit USE_MACROS = (WIDTH * DEPTH) > 4096;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  // write controls
  // With WR_REG set, wr_en and wr_addr are given a cycle ahead of wr_data and held in flops here,
  // so that every macro write enable and address pin is driven straight from a flop.
  logic write;
  logic [ADDR_W-1:0] write_addr;

  if (WR_REG) begin : g_wr_reg
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write <= 1'b0;
      end else begin
        write <= wr_en;
      end
    end

    always_ff @(posedge clk) begin
      write_addr <= wr_addr;
    end
  end else begin : g_wr_direct
    assign write = wr_en;
    assign write_addr = wr_addr;
  end

  if (!USE_MACROS) begin : g_array
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (write) begin
        mem[write_addr] <= wr_data;
      end
    end

    // a read of the address being written returns the old word
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end
  end

`ifdef SYNTHESIS
  // register-file macros
  // The shallowest macro that holds DEPTH is used, and arrays deeper than 128 words are stacked in
  // 128-word rows. A row select is registered with the read so that rd_data holds while rd_en is low.
  if (USE_MACROS) begin : g_macro
    localparam int unsigned MACRO_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
    localparam int unsigned MACRO_WIDTH = (DEPTH <= 32) ? 46 : 64;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned FULL_ADDR_W = MACRO_ADDR_W + ROW_W;

    logic [FULL_ADDR_W-1:0] rd_full;
    logic [FULL_ADDR_W-1:0] wr_full;
    logic [ROW_W-1:0] rd_row;
    logic [COLS*MACRO_WIDTH-1:0] wr_word;
    logic [COLS*MACRO_WIDTH-1:0] rd_word[ROWS];

    assign rd_full = FULL_ADDR_W'(rd_addr);
    assign wr_full = FULL_ADDR_W'(write_addr);
    assign wr_word = (COLS * MACRO_WIDTH)'(wr_data);

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_row <= rd_full[FULL_ADDR_W-1:MACRO_ADDR_W];
      end
    end

    assign rd_data = WIDTH'(rd_word[rd_row]);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_rd_en;
      logic row_wr_en;

      assign row_rd_en = rd_en && (rd_full[FULL_ADDR_W-1:MACRO_ADDR_W] == ROW_W'(row));

      // the row select of a registered write is decoded ahead of its flop
      if (WR_REG) begin : g_wr_row_reg
        logic [FULL_ADDR_W-1:0] early_full;

        assign early_full = FULL_ADDR_W'(wr_addr);

        always_ff @(posedge clk) begin
          if (!rst_n) begin
            row_wr_en <= 1'b0;
          end else begin
            row_wr_en <= wr_en && (early_full[FULL_ADDR_W-1:MACRO_ADDR_W] == ROW_W'(row));
          end
        end
      end else begin : g_wr_row_direct
        assign row_wr_en = write && (wr_full[FULL_ADDR_W-1:MACRO_ADDR_W] == ROW_W'(row));
      end

      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (MACRO_DEPTH == 32) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk(clk),
              .ren_in(row_rd_en),
              .raddr_in(rd_full[MACRO_ADDR_W-1:0]),
              .rdata_out(rd_word[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk(clk),
              .wen_in(row_wr_en),
              .waddr_in(wr_full[MACRO_ADDR_W-1:0]),
              .wdata_in(wr_word[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in({MACRO_WIDTH{1'b1}})
          );
        end else if (MACRO_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk(clk),
              .ren_in(row_rd_en),
              .raddr_in(rd_full[MACRO_ADDR_W-1:0]),
              .rdata_out(rd_word[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk(clk),
              .wen_in(row_wr_en),
              .waddr_in(wr_full[MACRO_ADDR_W-1:0]),
              .wdata_in(wr_word[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in({MACRO_WIDTH{1'b1}})
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk(clk),
              .ren_in(row_rd_en),
              .raddr_in(rd_full[MACRO_ADDR_W-1:0]),
              .rdata_out(rd_word[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk(clk),
              .wen_in(row_wr_en),
              .waddr_in(wr_full[MACRO_ADDR_W-1:0]),
              .wdata_in(wr_word[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in({MACRO_WIDTH{1'b1}})
          );
        end
      end
    end
  end
`endif

endmodule
