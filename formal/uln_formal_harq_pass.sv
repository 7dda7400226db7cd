module uln_formal_harq_pass
  import uln_pkg::*;
  import uln_harq_pkg::*;
#(
    parameter int unsigned LANES = 4,
    parameter bit FORMAT_FREE = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic block_valid,
    input harq_pass_t block,
    input logic loaded_valid,
    input harq_loaded_t loaded,
    input logic count_valid,
    input logic [COL_W-1:0] count,
    input logic rsp_valid,
    input logic [AXI_DATA_W-1:0] rsp_data,
    input logic rsp_last,
    input logic rsp_error,
    input logic [LANES-1:0][SOFT_W-1:0] bank_rd_data,
    input logic wr_req_ready,
    input logic wr_dat_ready,
    input logic wr_done_valid,
    input logic wr_done_error,
    input logic [MAX_JOB_SLOTS-1:0] kill
);

  localparam int SOFT_LIMIT = (1 << (SOFT_W - 1)) - 1;
  localparam int unsigned GROUPS = (LANES + AXI_BYTES - 1) / AXI_BYTES;
  localparam int unsigned GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  localparam logic [SOFT_W-1:0] SOFT_WRAP = {1'b1, {(SOFT_W - 1) {1'b0}}};

  if (LANES * 6 > AXI_DATA_W) begin : g_size
    $error("the 6-bit lanes of a column must fit one beat");
  end

  logic block_take;
  logic count_take;
  logic done_valid;
  logic done_core;
  logic done_bank;
  logic [COL_W-1:0] done_top_col;
  logic [MAX_COLS-1:0] done_written;
  logic rsp_ready;

  uln_chan_fill_if #(.LANES(LANES)) bank ();
  uln_dma_wr_if harq_wr ();

  // stored bytes, bank read data and the write engine are left free
  assign bank.rd_data = bank_rd_data;
  assign harq_wr.req_ready = wr_req_ready;
  assign harq_wr.dat_ready = wr_dat_ready;
  assign harq_wr.done_valid = wr_done_valid;
  assign harq_wr.done_error = wr_done_error;

  uln_harq_pass #(
      .LANES(LANES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .block_valid(block_valid),
      .block_take(block_take),
      .block(block),
      .loaded_valid(loaded_valid),
      .loaded(loaded),
      .count_valid(count_valid),
      .count_take(count_take),
      .count(count),
      .done_valid(done_valid),
      .done_core(done_core),
      .done_bank(done_bank),
      .done_top_col(done_top_col),
      .done_written(done_written),
      .bank(bank),
      .rsp_valid(rsp_valid),
      .rsp_ready(rsp_ready),
      .rsp_data(rsp_data),
      .rsp_last(rsp_last),
      .rsp_error(rsp_error),
      .harq_wr(harq_wr),
      .kill(kill)
  );

  // reset in the first cycle
  uln_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

`ifdef FORMAL
  // formats 0 to 2 only, since a write of 3 to the register is ignored
  // The wide task keeps format 0, the only one whose columns take two beats at 66 lanes, because
  // the free format took it past its time limit.
  always_comb begin
    if (block_valid) begin
      assume (block.info.format != 2'd3);
      assume (FORMAT_FREE || (block.info.format == HARQ_FMT_8BIT));
    end
  end

  // combine is sat(h + x, 127), with h the expanded stored value
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      int exact;
      int limited;
      exact   = int'($signed(dut.combine_h[lane])) + int'($signed(dut.combine_x[lane]));
      limited = (exact > SOFT_LIMIT) ? SOFT_LIMIT : (exact < -SOFT_LIMIT) ? -SOFT_LIMIT : exact;
      if (rst_n && dut.s2_valid && dut.s2_lane_valid[lane] && !dut.s2_filler[lane]) begin
        assert (int'($signed(dut.combine_sum[lane])) == limited);
      end
    end
  end

  // the bank copy never carries -128
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (rst_n && bank.wr_en) begin
        assert (bank.wr_data[lane] != SOFT_WRAP);
      end
    end
  end

  // Every write-back lane of a column is a code other than -2^(W-1) in the entry's format, and
  // the bits past its last lane are zero. No 6-bit lane crosses a beat at these lane counts, so
  // each lane is judged in the beat that holds it.
  logic [GROUP_W-1:0] wr_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_beat <= '0;
    end else if (harq_wr.dat_valid && harq_wr.dat_ready) begin
      wr_beat <= harq_wr.dat_last ? '0 : wr_beat + 1'b1;
    end
  end

  // each lane is sliced at a fixed position for each format, so no shifter enters the model
  function automatic logic [SOFT_W-1:0] wrap_code(input int unsigned width);
    return SOFT_W'(1) << (width - 1);
  endfunction

  function automatic int unsigned lane_end(input logic [HARQ_FMT_W-1:0] format,
                                           input logic [LANE_COUNT_W-1:0] lanes);
    case (format)
      HARQ_FMT_6BIT: return 6 * int'(lanes);
      HARQ_FMT_4BIT: return 4 * int'(lanes);
      default: return SOFT_W * int'(lanes);
    endcase
  endfunction

  always_comb begin
    logic [HARQ_FMT_W-1:0] format;
    logic [LANE_COUNT_W-1:0] lanes;
    int unsigned used_bits;
    format = dut.entry_format[dut.data_ptr];
    lanes = dut.entry_lanes[dut.data_ptr];
    used_bits = lane_end(format, lanes);
    for (int width = 4; width <= SOFT_W; width += 2) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (rst_n && harq_wr.dat_valid && (harq_code_w(
                format
            ) == width) && (LANE_COUNT_W'(lane) < lanes) &&
                (int'(wr_beat) == (width * lane) / AXI_DATA_W)) begin
          assert ((harq_wr.dat_data[(width*lane)%AXI_DATA_W+:SOFT_W] & SOFT_W'((1 << width) - 1)) !=
                  wrap_code(width));
        end
      end
    end
    for (int bit_index = 0; bit_index < AXI_DATA_W; bit_index++) begin
      if (rst_n && harq_wr.dat_valid && (int'(wr_beat) * AXI_DATA_W + bit_index >= used_bits) &&
          (bit_index < 8 * int'(harq_wr.dat_count))) begin
        assert (!harq_wr.dat_data[bit_index]);
      end
    end
  end

  // Invariants that make the write-back rules inductive: the lane masks of a stage match its lane
  // count, a stage-three sum is zero past its lanes, and every entry already meets the rules.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (rst_n && dut.s1_valid) begin
        assert (dut.s1_lane_valid[lane] == (lane < int'(dut.s1_lanes)));
      end
      if (rst_n && dut.s2_valid) begin
        assert (dut.s2_lane_valid[lane] == (lane < int'(dut.s2_lanes)));
      end
      if (rst_n && dut.s3_valid && (lane >= int'(dut.s3_lanes))) begin
        assert (dut.s3_sum[lane] == '0);
      end
    end
  end

  always_comb begin
    for (int entry = 0; entry < WRITE_ENTRIES; entry++) begin
      logic [LANES*SOFT_W+SOFT_W-1:0] column;
      int unsigned used_bits;
      column = {{SOFT_W{1'b0}}, dut.entry_data[entry]};
      used_bits = lane_end(dut.entry_format[entry], dut.entry_lanes[entry]);
      for (int width = 4; width <= SOFT_W; width += 2) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (rst_n && dut.entry_valid[entry] && (harq_code_w(
                  dut.entry_format[entry]
              ) == width) && (LANE_COUNT_W'(lane) < dut.entry_lanes[entry])) begin
            assert ((column[width*lane+:SOFT_W] & SOFT_W'((1 << width) - 1)) != wrap_code(width));
          end
        end
      end
      for (int bit_index = 0; bit_index < LANES * SOFT_W; bit_index++) begin
        if (rst_n && dut.entry_valid[entry] && (bit_index >= used_bits)) begin
          assert (!column[bit_index]);
        end
      end
    end
  end
`endif

endmodule
