module uln_chan_mem
  import uln_pkg::*;
  import uln_core_pkg::*;
#(
    parameter int unsigned LANES = 384,
    parameter int unsigned CHAN_LATENCY = 2,
    localparam int unsigned FILL_W = fill_width(LANES)
) (
    input logic clk,
    input logic rst_n,
    input logic core_id,

    uln_chan_fill_if.mem fill,
    uln_chan_fill_if.mem comb,

    input logic rd_en,
    input logic rd_take,
    input logic rd_bank,
    input logic [COL_W-1:0] rd_col,
    input logic rd_written,
    input logic [FILL_W-1:0] rd_lo,
    input logic [FILL_W-1:0] rd_hi,
    output logic [LANES-1:0][SOFT_W-1:0] rd_data
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned COLUMN_W = LANES * SOFT_W;
  localparam logic [SOFT_W-1:0] FILLER_VALUE = SOFT_W'(SOFT_MAX);

  typedef logic [LANES-1:0][SOFT_W-1:0] column_t;

  if (CHAN_LATENCY < 2) begin : g_bad_latency
    $error("uln_chan_mem needs CHAN_LATENCY >= 2");
  end

  logic fill_rd_hit;
  logic fill_wr_hit;
  logic fill_rd_pending;
  logic fill_rd_bank_q;
  logic comb_rd_hit;
  logic comb_wr_hit;
  logic comb_rd_pending;
  logic comb_rd_bank_q;
  column_t bank_data[BANKS];

  assign fill_rd_hit = fill.rd_en && (fill.core == core_id);
  assign fill_wr_hit = fill.wr_en && (fill.core == core_id);
  assign comb_rd_hit = comb.rd_en && (comb.core == core_id);
  assign comb_wr_hit = comb.wr_en && (comb.core == core_id);

  // registered write ports
  // Each load port's write is registered ahead of the bank write mux, so the bank select reaches
  // its write muxes from a flop. The write then lands a cycle late, and a read of that column in
  // the landing cycle returns the registered word because the ram still holds the old one.
  logic fill_wq_valid;
  logic fill_wq_bank;
  logic [COL_W-1:0] fill_wq_col;
  column_t fill_wq_data;
  logic comb_wq_valid;
  logic comb_wq_bank;
  logic [COL_W-1:0] comb_wq_col;
  column_t comb_wq_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_wq_valid <= 1'b0;
      comb_wq_valid <= 1'b0;
    end else begin
      fill_wq_valid <= fill_wr_hit;
      comb_wq_valid <= comb_wr_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_wr_hit) begin
      fill_wq_bank <= fill.wr_bank;
      fill_wq_col  <= fill.wr_col;
      fill_wq_data <= fill.wr_data;
    end
    if (comb_wr_hit) begin
      comb_wq_bank <= comb.wr_bank;
      comb_wq_col  <= comb.wr_col;
      comb_wq_data <= comb.wr_data;
    end
  end

  // banks
  // the input path and the combiner work on different banks, and the bank being loaded is never
  // decoded; a clash on one bank is flagged by the checker, and the fill side then wins
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic fill_rd;
    logic comb_rd;
    logic dec_rd;
    logic fill_wr;
    logic comb_wr;
    logic [COL_W-1:0] rd_addr;

    assign fill_rd = fill_rd_hit && (fill.rd_bank == 1'(bank));
    assign comb_rd = comb_rd_hit && (comb.rd_bank == 1'(bank));
    assign dec_rd  = rd_en && rd_written && (rd_bank == 1'(bank));
    assign fill_wr = fill_wq_valid && (fill_wq_bank == 1'(bank));
    assign comb_wr = comb_wq_valid && (comb_wq_bank == 1'(bank));

    always_comb begin
      if (fill_rd) begin
        rd_addr = fill.rd_col;
      end else if (comb_rd) begin
        rd_addr = comb.rd_col;
      end else begin
        rd_addr = rd_col;
      end
    end

    uln_ram_1r1w #(
        .WIDTH(COLUMN_W),
        .DEPTH(MAX_COLS)
    ) u_ram (
        .clk(clk),
        .rd_en(fill_rd || comb_rd || dec_rd),
        .rd_addr(rd_addr),
        .rd_data(bank_data[bank]),
        .wr_en(fill_wr || comb_wr),
        .wr_addr(fill_wr ? fill_wq_col : comb_wq_col),
        .wr_data(fill_wr ? fill_wq_data : comb_wq_data)
    );
  end

  // load-side read return, with the word landing in the read cycle forwarded
  logic fill_fwd;
  logic comb_fwd;
  column_t fill_fwd_data;
  column_t comb_fwd_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_rd_pending <= 1'b0;
      comb_rd_pending <= 1'b0;
    end else begin
      fill_rd_pending <= fill_rd_hit;
      comb_rd_pending <= comb_rd_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_rd_hit) begin
      fill_rd_bank_q <= fill.rd_bank;
      fill_fwd <= fill_wq_valid && (fill_wq_bank == fill.rd_bank) && (fill_wq_col == fill.rd_col);
    end
    if (comb_rd_hit) begin
      comb_rd_bank_q <= comb.rd_bank;
      comb_fwd <= comb_wq_valid && (comb_wq_bank == comb.rd_bank) && (comb_wq_col == comb.rd_col);
    end
    if (fill_wq_valid) begin
      fill_fwd_data <= fill_wq_data;
    end
    if (comb_wq_valid) begin
      comb_fwd_data <= comb_wq_data;
    end
  end

  always_comb begin
    if (!fill_rd_pending) begin
      fill.rd_data = '0;
    end else if (fill_fwd) begin
      fill.rd_data = fill_fwd_data;
    end else begin
      fill.rd_data = bank_data[fill_rd_bank_q];
    end
    if (!comb_rd_pending) begin
      comb.rd_data = '0;
    end else if (comb_fwd) begin
      comb.rd_data = comb_fwd_data;
    end else begin
      comb.rd_data = bank_data[comb_rd_bank_q];
    end
  end

  // filler and written masks
  logic dec_pending;
  logic dec_bank_q;
  logic dec_written_q;
  logic [LANES-1:0] dec_filler_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec_pending <= 1'b0;
    end else begin
      dec_pending <= rd_en && rd_take;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      dec_bank_q <= rd_bank;
      dec_written_q <= rd_written;
      for (int lane = 0; lane < LANES; lane++) begin
        dec_filler_q[lane] <= (FILL_W'(lane) >= rd_lo) && (FILL_W'(lane) < rd_hi);
      end
    end
  end

  // decoder read data
  column_t dec_column;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (dec_filler_q[lane]) begin
        dec_column[lane] = FILLER_VALUE;
      end else if (dec_written_q) begin
        dec_column[lane] = bank_data[dec_bank_q][lane];
      end else begin
        dec_column[lane] = '0;
      end
    end
  end

  // output delay
  column_t dec_pipe[CHAN_LATENCY-1];

  for (genvar step = 0; step < CHAN_LATENCY - 1; step++) begin : g_out
    logic valid_in;
    column_t column_in;

    if (step == 0) begin : g_from_bank
      assign valid_in  = dec_pending;
      assign column_in = dec_column;
    end else begin : g_from_pipe
      assign valid_in  = g_out[step-1].g_valid.valid_q;
      assign column_in = dec_pipe[step-1];
    end

    if (step < CHAN_LATENCY - 2) begin : g_valid
      logic valid_q;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          valid_q <= 1'b0;
        end else begin
          valid_q <= valid_in;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (valid_in) begin
        dec_pipe[step] <= column_in;
      end
    end
  end

  assign rd_data = dec_pipe[CHAN_LATENCY-2];

endmodule
