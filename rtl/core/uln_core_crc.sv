module uln_core_crc
  import uln_pkg::*;
  import uln_core_pkg::*;
#(
    parameter int unsigned LANES = 384
) (
    input logic clk,
    input logic rst_n,
    input logic setup,
    input logic [1:0] poly_sel,
    input logic [3:0] zc_a,
    input logic [2:0] zc_j,
    output logic ready,

    input logic clear,
    input logic col_valid,
    input logic [LANES-1:0] col_bits,
    output logic zero
);

  // generator polynomials with the x^D term
  localparam logic [CRC_W:0] POLY_24A = 25'h1864CFB;
  localparam logic [CRC_W:0] POLY_24B = 25'h1800063;
  localparam logic [CRC_W:0] POLY_16 = 25'h0011021;
  localparam int unsigned POLY_COUNT = 3;
  localparam int unsigned STEP_W = 5;

  typedef logic [CRC_W-1:0] residue_t;
  typedef residue_t [LANES-1:0] lane_table_t;
  typedef residue_t [CRC_W-1:0] square_table_t;

  typedef enum logic [2:0] {
    SETUP_IDLE,
    SETUP_POWER,
    SETUP_SQUARE,
    SETUP_COLUMNS,
    SETUP_DONE
  } setup_state_e;

  function automatic logic [CRC_W:0] poly_of(input int unsigned sel);
    case (sel)
      0: return POLY_24A;
      1: return POLY_24B;
      default: return POLY_16;
    endcase
  endfunction

  function automatic residue_t times_x(input residue_t value, input logic [CRC_W:0] poly);
    logic [CRC_W:0] wide;
    wide = {value, 1'b0};
    if (poly[CRC_W] ? wide[CRC_W] : wide[16]) begin
      wide = wide ^ poly;
    end
    return wide[CRC_W-1:0];
  endfunction

  // x^(-1-z) for every lane, so a column folds into the residue without depending on Zc
  function automatic lane_table_t lane_powers(input logic [CRC_W:0] poly);
    logic [CRC_W:0] value;
    lane_table_t table_out;
    value = (CRC_W + 1)'(1);
    for (int lane = 0; lane < LANES; lane++) begin
      if (value[0]) begin
        value = (value ^ poly) >> 1;
      end else begin
        value = value >> 1;
      end
      table_out[lane] = value[CRC_W-1:0];
    end
    return table_out;
  endfunction

  // x^(2k), the images of the basis under squaring
  function automatic square_table_t square_powers(input logic [CRC_W:0] poly);
    residue_t value;
    square_table_t table_out;
    value = CRC_W'(1);
    for (int k = 0; k < CRC_W; k++) begin
      table_out[k] = value;
      value = times_x(times_x(value, poly), poly);
    end
    return table_out;
  endfunction

  localparam lane_table_t LANE_TABLE[POLY_COUNT] = '{
      lane_powers(POLY_24A),
      lane_powers(POLY_24B),
      lane_powers(POLY_16)
  };
  localparam square_table_t SQUARE_TABLE[POLY_COUNT] = '{
      square_powers(POLY_24A),
      square_powers(POLY_24B),
      square_powers(POLY_16)
  };

  setup_state_e state;
  logic [CRC_W:0] poly;
  logic [1:0] sel;
  logic [STEP_W-1:0] steps;
  residue_t power;
  residue_t column_matrix[CRC_W];

  // x^Zc from x^a and j squarings, then x^(Zc+k) for every k
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SETUP_IDLE;
      steps <= '0;
      sel   <= '0;
    end else begin
      case (state)
        SETUP_IDLE: begin
          if (setup) begin
            sel   <= poly_sel;
            steps <= STEP_W'(zc_a);
            state <= SETUP_POWER;
          end
        end
        SETUP_POWER: begin
          steps <= steps - 1'b1;
          if (steps == STEP_W'(1)) begin
            steps <= STEP_W'(zc_j);
            state <= (zc_j == '0) ? SETUP_COLUMNS : SETUP_SQUARE;
          end
        end
        SETUP_SQUARE: begin
          steps <= steps - 1'b1;
          if (steps == STEP_W'(1)) begin
            steps <= '0;
            state <= SETUP_COLUMNS;
          end
        end
        SETUP_COLUMNS: begin
          steps <= steps + 1'b1;
          if (steps == STEP_W'(CRC_W - 1)) begin
            state <= SETUP_DONE;
          end
        end
        default: begin
          if (setup) begin
            sel   <= poly_sel;
            steps <= STEP_W'(zc_a);
            state <= SETUP_POWER;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    case (state)
      SETUP_IDLE, SETUP_DONE: begin
        poly  <= poly_of(int'(poly_sel));
        power <= CRC_W'(1);
      end
      SETUP_POWER: begin
        power <= times_x(power, poly);
      end
      SETUP_SQUARE: begin
        residue_t squared;
        squared = '0;
        for (int k = 0; k < CRC_W; k++) begin
          if (power[k]) begin
            squared = squared ^ SQUARE_TABLE[sel][k];
          end
        end
        power <= squared;
      end
      default: begin
        column_matrix[steps] <= power;
        power <= times_x(power, poly);
      end
    endcase
  end

  assign ready = (state == SETUP_DONE);

  // residue of the columns so far: r <- x^Zc (r + sum of bit z times x^(-1-z))
  logic fold_valid;
  residue_t fold;
  residue_t residue;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fold_valid <= 1'b0;
    end else begin
      fold_valid <= col_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (col_valid) begin
      residue_t sum;
      sum = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (col_bits[lane]) begin
          sum = sum ^ LANE_TABLE[sel][lane];
        end
      end
      fold <= sum;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      residue <= '0;
    end else if (fold_valid) begin
      residue_t product;
      residue_t operand;
      operand = residue ^ fold;
      product = '0;
      for (int k = 0; k < CRC_W; k++) begin
        if (operand[k]) begin
          product = product ^ column_matrix[k];
        end
      end
      residue <= product;
    end
  end

  assign zero = (residue == '0) && !fold_valid;

endmodule
