module uln_rr_accum
  import uln_pkg::*;
  import uln_rr_pkg::*;
#(
    parameter int unsigned LANES = 384
) (
    input logic clk,
    input logic rst_n,

    input logic ctx_valid,
    output logic ctx_ready,
    input bank_ctx_t ctx,

    input  logic   in_valid,
    output logic   in_ready,
    // verilator lint_off UNUSEDSIGNAL
    // llrs past the count arrive as zero, so the count is not needed here
    input  piece_t in_piece,
    // verilator lint_on UNUSEDSIGNAL

    uln_chan_fill_if.path bank,

    output logic done_valid,
    output logic done_core,
    output logic done_bank,
    output logic [COL_W-1:0] done_top_col,
    output logic [MAX_COLS-1:0] done_written
);

  localparam int unsigned FINE_W = $clog2(RUN_LLRS);
  localparam int unsigned COARSE_W = LANE_W - FINE_W;
  localparam int unsigned WIDE_LLRS = 2 * RUN_LLRS;

  typedef logic [LANES-1:0][SOFT_W-1:0] column_t;
  typedef logic [LANES-1:0][CH_LLR_W-1:0] placed_t;
  typedef logic [WIDE_LLRS-1:0][CH_LLR_W-1:0] wide_t;

  // block state
  logic in_block;
  logic last_taken;
  bank_ctx_t blk;
  logic [MAX_COLS-1:0] written;
  logic [COL_W-1:0] top_col;
  logic take;
  logic block_done;

  // fine shift stage
  logic fine_valid;
  logic fine_last;
  logic [COL_W-1:0] fine_col;
  logic [COARSE_W-1:0] fine_coarse;
  wide_t fine_llr;

  // read stage
  logic read_valid;
  logic read_last;
  logic [COL_W-1:0] read_col;
  placed_t read_llr;
  logic read_written;

  // add stage
  logic add_valid;
  logic add_last;
  logic [COL_W-1:0] add_col;
  placed_t add_llr;
  logic add_from_zero;
  logic add_from_write;
  logic add_from_prior;

  // write stage and the write before it
  logic write_valid;
  logic write_last;
  logic [COL_W-1:0] write_col;
  column_t write_data;
  column_t prior_data;

  column_t base;
  column_t sum;

  assign ctx_ready = !in_block;
  assign in_ready = in_block && !last_taken;
  assign take = in_valid && in_ready;

  // block start and finish
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_block <= 1'b0;
      last_taken <= 1'b0;
      written <= '0;
      top_col <= '0;
      block_done <= 1'b0;
    end else begin
      block_done <= write_valid && write_last;
      if (!in_block && ctx_valid) begin
        in_block <= 1'b1;
        last_taken <= 1'b0;
        written <= '0;
        top_col <= '0;
      end else begin
        if (take && in_piece.block_last) begin
          last_taken <= 1'b1;
        end
        if (write_valid && write_last) begin
          in_block <= 1'b0;
        end
        if (read_valid) begin
          written[read_col] <= 1'b1;
          if (read_col > top_col) begin
            top_col <= read_col;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!in_block && ctx_valid) begin
      blk <= ctx;
    end
  end

  // outcome of the block, fixed once its last piece has been read
  always_ff @(posedge clk) begin
    if (read_valid && read_last) begin
      done_written <= written | (MAX_COLS'(1) << read_col);
      done_top_col <= (read_col > top_col) ? read_col : top_col;
    end
  end

  assign done_valid = rst_n && block_done;
  assign done_core  = blk.core;
  assign done_bank  = blk.bank;

  // valid pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fine_valid  <= 1'b0;
      read_valid  <= 1'b0;
      add_valid   <= 1'b0;
      write_valid <= 1'b0;
    end else begin
      fine_valid  <= take;
      read_valid  <= fine_valid;
      add_valid   <= read_valid;
      write_valid <= add_valid;
    end
  end

  // shift within 64 lanes
  always_ff @(posedge clk) begin
    if (take) begin
      fine_last <= in_piece.block_last;
      fine_col <= in_piece.col;
      fine_coarse <= in_piece.lane[LANE_W-1:FINE_W];
      fine_llr <= wide_t'(in_piece.llr) << (CH_LLR_W * in_piece.lane[FINE_W-1:0]);
    end
  end

  // place in 64-lane slots
  always_ff @(posedge clk) begin
    if (fine_valid) begin
      read_last <= fine_last;
      read_col  <= fine_col;
      for (int z = 0; z < LANES; z++) begin
        read_llr[z] <= '0;
        if (fine_coarse == COARSE_W'(z / RUN_LLRS)) begin
          read_llr[z] <= fine_llr[z%RUN_LLRS];
        end else if (z >= RUN_LLRS && fine_coarse == COARSE_W'(z / RUN_LLRS - 1)) begin
          read_llr[z] <= fine_llr[RUN_LLRS+z%RUN_LLRS];
        end
      end
    end
  end

  // read, and pick where the old column comes from
  assign read_written = written[read_col];
  assign bank.core = blk.core;
  assign bank.rd_bank = blk.bank;
  assign bank.wr_bank = blk.bank;
  assign bank.rd_en = rst_n && read_valid && read_written;
  assign bank.rd_col = read_col;

  // A column written in the last two cycles is not yet in the bank as the
  // read saw it, so its value is taken from the write registers instead.
  always_ff @(posedge clk) begin
    if (read_valid) begin
      add_last <= read_last;
      add_col <= read_col;
      add_llr <= read_llr;
      add_from_zero <= !read_written;
      add_from_write <= read_written && add_valid && add_col == read_col;
      add_from_prior <= read_written && write_valid && write_col == read_col;
    end
  end

  // saturating add
  always_comb begin
    for (int z = 0; z < LANES; z++) begin
      if (add_from_zero) begin
        base[z] = '0;
      end else if (add_from_write) begin
        base[z] = write_data[z];
      end else if (add_from_prior) begin
        base[z] = prior_data[z];
      end else begin
        base[z] = bank.rd_data[z];
      end
      sum[z] = sat_add_soft(base[z], SOFT_W'($signed(add_llr[z])));
    end
  end

  always_ff @(posedge clk) begin
    if (add_valid) begin
      write_last <= add_last;
      write_col  <= add_col;
      write_data <= sum;
    end
    if (write_valid) begin
      prior_data <= write_data;
    end
  end

  assign bank.wr_en   = rst_n && write_valid;
  assign bank.wr_col  = write_col;
  assign bank.wr_data = write_data;

endmodule
