module uln_ram_1rw #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic en,
    input logic we,
    input logic [ADDR_W-1:0] addr,
    input logic [WIDTH-1:0] wr_data,
    output logic [WIDTH-1:0] rd_data
);

`ifdef SYNTHESIS
  localparam bit USE_MACROS = (WIDTH * DEPTH) > 4096;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (!USE_MACROS) begin : g_array
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        rd_data <= mem[addr];
      end
    end
  end

`ifdef SYNTHESIS
  // one-port sram macros
  // Up to 64 words use the 64 by 256 macro, deeper arrays are stacked in 256 by 32 rows. The macro
  // has no write mask and returns the written word on a write, so the output register is bypassed
  // only on reads to keep rd_data unchanged across writes.
  if (USE_MACROS) begin : g_macro
    localparam int unsigned MACRO_DEPTH = (DEPTH <= 64) ? 64 : 256;
    localparam int unsigned MACRO_WIDTH = (DEPTH <= 64) ? 256 : 32;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned FULL_ADDR_W = MACRO_ADDR_W + ROW_W;

    logic [FULL_ADDR_W-1:0] full_addr;
    logic [ROW_W-1:0] rd_row;
    logic read_done;
    logic [WIDTH-1:0] rd_hold;
    logic [COLS*MACRO_WIDTH-1:0] wr_word;
    logic [COLS*MACRO_WIDTH-1:0] rd_word[ROWS];

    assign full_addr = FULL_ADDR_W'(addr);
    assign wr_word   = (COLS * MACRO_WIDTH)'(wr_data);

    always_ff @(posedge clk) begin
      read_done <= en && !we;
      if (en && !we) begin
        rd_row <= full_addr[FULL_ADDR_W-1:MACRO_ADDR_W];
      end
      if (read_done) begin
        rd_hold <= WIDTH'(rd_word[rd_row]);
      end
    end

    assign rd_data = read_done ? WIDTH'(rd_word[rd_row]) : rd_hold;

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_en;

      assign row_en = en && (full_addr[FULL_ADDR_W-1:MACRO_ADDR_W] == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (MACRO_DEPTH == 64) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk(clk),
              .ce_in(row_en),
              .we_in(we),
              .addr_in(full_addr[MACRO_ADDR_W-1:0]),
              .wd_in(wr_word[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(rd_word[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk(clk),
              .ce_in(row_en),
              .we_in(we),
              .addr_in(full_addr[MACRO_ADDR_W-1:0]),
              .wd_in(wr_word[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(rd_word[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end
  end
`endif

endmodule
