module rr_bank_model
  import uln_pkg::*;
#(
    parameter int unsigned LANES = 384
) (
    input logic clk,
    input logic rst_n,
    uln_chan_fill_if.mem port
);

  localparam int unsigned CORES = 2;
  localparam int unsigned BANKS = 2;

  typedef logic [LANES-1:0][SOFT_W-1:0] column_t;

  column_t mem[CORES][BANKS][MAX_COLS];

  // Read data is valid for one cycle only, and reads back as -127 in every
  // lane otherwise so that a stale use shows up. A read of the column being
  // written returns the old word, as the RAM wrapper does.
  always @(posedge clk) begin
    if (rst_n && port.rd_en) begin
      port.rd_data <= mem[port.core][port.rd_bank][port.rd_col];
    end else begin
      port.rd_data <= {LANES{8'h81}};
    end
    if (rst_n && port.wr_en) begin
      mem[port.core][port.wr_bank][port.wr_col] <= port.wr_data;
    end
  end

endmodule
