module uln_crc #(
    parameter int unsigned WIDTH = 24,
    parameter logic [WIDTH-1:0] POLY = 24'h864CFB,
    parameter int unsigned DATA_W = 256,
    localparam int unsigned BYTES = DATA_W / 8,
    localparam int unsigned BYTES_W = $clog2(BYTES + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_start,
    input logic in_last,
    input logic [BYTES_W-1:0] in_bytes,
    input logic [DATA_W-1:0] in_data,
    output logic out_valid,
    output logic [WIDTH-1:0] crc
);

  typedef logic [WIDTH-1:0][DATA_W-1:0] data_masks_t;
  typedef logic [WIDTH-1:0][WIDTH-1:0] state_masks_t;
  typedef state_masks_t [BYTES_W-1:0] tail_masks_t;

  // register bit b after DATA_W input bits from a zero register, as a mask over the input
  function automatic data_masks_t data_masks();
    data_masks_t reg_mask;
    logic [DATA_W-1:0] feedback;
    reg_mask = '0;
    for (int step = 0; step < int'(DATA_W); step++) begin
      feedback = reg_mask[WIDTH-1];
      feedback[DATA_W-1-step] = ~feedback[DATA_W-1-step];
      for (int b = WIDTH - 1; b > 0; b--) begin
        reg_mask[b] = reg_mask[b-1] ^ (POLY[b] ? feedback : '0);
      end
      reg_mask[0] = POLY[0] ? feedback : '0;
    end
    return reg_mask;
  endfunction

  // register bit b after a run of zero bits, as a mask over the old register
  function automatic state_masks_t advance_masks(input int unsigned zero_bits);
    state_masks_t reg_mask;
    logic [WIDTH-1:0] feedback;
    for (int b = 0; b < int'(WIDTH); b++) begin
      reg_mask[b] = '0;
      reg_mask[b][b] = 1'b1;
    end
    for (int step = 0; step < int'(zero_bits); step++) begin
      feedback = reg_mask[WIDTH-1];
      for (int b = WIDTH - 1; b > 0; b--) begin
        reg_mask[b] = reg_mask[b-1] ^ (POLY[b] ? feedback : '0);
      end
      reg_mask[0] = POLY[0] ? feedback : '0;
    end
    return reg_mask;
  endfunction

  function automatic tail_masks_t tail_masks();
    tail_masks_t result;
    for (int k = 0; k < int'(BYTES_W); k++) begin
      result[k] = advance_masks(8 << k);
    end
    return result;
  endfunction

  function automatic logic [WIDTH-1:0] apply(input state_masks_t masks,
                                             input logic [WIDTH-1:0] value);
    logic [WIDTH-1:0] result;
    for (int b = 0; b < int'(WIDTH); b++) begin
      result[b] = ^(masks[b] & value);
    end
    return result;
  endfunction

  localparam data_masks_t DATA_MASKS = data_masks();
  localparam state_masks_t FULL_MASKS = advance_masks(DATA_W);
  localparam tail_masks_t TAIL_MASKS = tail_masks();

  // a short last chunk is moved to the low end so its bytes enter last. The leading zeros
  // leave the data term unchanged, and only the register needs the shorter advance.
  logic align_valid;
  logic align_start;
  logic align_last;
  logic [BYTES_W-1:0] align_bytes;
  logic [DATA_W-1:0] aligned;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      align_valid <= 1'b0;
    end else begin
      align_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      align_start <= in_start;
      align_last <= in_last;
      align_bytes <= in_bytes;
      aligned <= in_data >> (8 * (int'(BYTES) - int'(in_bytes)));
    end
  end

  // data term
  logic term_valid;
  logic term_start;
  logic term_last;
  logic [BYTES_W-1:0] term_bytes;
  logic [WIDTH-1:0] term;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      term_valid <= 1'b0;
    end else begin
      term_valid <= align_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (align_valid) begin
      term_start <= align_start;
      term_last  <= align_last;
      term_bytes <= align_bytes;
      for (int b = 0; b < int'(WIDTH); b++) begin
        term[b] <= ^(DATA_MASKS[b] & aligned);
      end
    end
  end

  // running register over whole chunks, the last chunk goes on to the tail
  logic [WIDTH-1:0] running;
  logic [WIDTH-1:0] base;
  logic tail_valid[BYTES_W+1];
  logic [BYTES_W-1:0] tail_bytes[BYTES_W+1];
  logic [WIDTH-1:0] tail_state[BYTES_W+1];
  logic [WIDTH-1:0] tail_term[BYTES_W+1];

  assign base = term_start ? '0 : running;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= '0;
    end else if (term_valid && !term_last) begin
      running <= apply(FULL_MASKS, base) ^ term;
    end
  end

  // tail, advance by 8 n zero bits with one bit of n per stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k <= int'(BYTES_W); k++) begin
        tail_valid[k] <= 1'b0;
      end
    end else begin
      tail_valid[0] <= term_valid && term_last;
      for (int k = 0; k < int'(BYTES_W); k++) begin
        tail_valid[k+1] <= tail_valid[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    tail_bytes[0] <= term_bytes;
    tail_state[0] <= base;
    tail_term[0]  <= term;
    for (int k = 0; k < int'(BYTES_W); k++) begin
      tail_bytes[k+1] <= tail_bytes[k];
      tail_term[k+1]  <= tail_term[k];
      tail_state[k+1] <= tail_bytes[k][k] ? apply(TAIL_MASKS[k], tail_state[k]) : tail_state[k];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= tail_valid[BYTES_W];
    end
  end

  always_ff @(posedge clk) begin
    crc <= tail_state[BYTES_W] ^ tail_term[BYTES_W];
  end

endmodule
