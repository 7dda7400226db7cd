package uln_harq_pkg;
  import uln_pkg::*;

  // two channel banks in each of two cores
  localparam int unsigned BLOCKS_IN_FLIGHT = 4;
  localparam int unsigned IN_FLIGHT_W = $clog2(BLOCKS_IN_FLIGHT + 1);

  // A write-back entry is reserved at issue, because the three pass stages behind it never stall,
  // and is freed with the last beat five cycles later for a one-beat column. Five entries keep
  // one column per cycle.
  localparam int unsigned WRITE_ENTRIES = 5;

  // lane counts up to LANES, and signed codeword offsets
  localparam int unsigned LANE_COUNT_W = ZC_W + 1;
  localparam int unsigned POS_W = N_W + 2;

  // companding curves, segment i of a format starting at code b and value a with step 2^s
  localparam int unsigned HARQ_SEGMENTS = 4;
  localparam int unsigned HARQ_CURVES = 2;
  localparam int unsigned SHIFT_W = 3;
  localparam int unsigned CODE_MAX_W = 6;

  typedef struct packed {
    logic [SOFT_W-1:0]  code;
    logic [SOFT_W-1:0]  value;
    logic [SHIFT_W-1:0] shift;
  } harq_segment_t;

  // curve 0 is format 1 (6-bit codes), curve 1 is format 2 (4-bit codes)
  localparam harq_segment_t [HARQ_CURVES-1:0][HARQ_SEGMENTS-1:0] HARQ_CURVE = '{
      0: '{
          0: '{8'd0, 8'd0, 3'd0},
          1: '{8'd16, 8'd16, 3'd1},
          2: '{8'd24, 8'd32, 3'd3},
          3: '{8'd28, 8'd64, 3'd4}
      },
      1: '{
          0: '{8'd0, 8'd0, 3'd0},
          1: '{8'd2, 8'd2, 3'd1},
          2: '{8'd3, 8'd4, 3'd2},
          3: '{8'd5, 8'd12, 3'd3}
      }
  };

  // stored bits per position of each format
  function automatic int unsigned harq_code_w(input logic [HARQ_FMT_W-1:0] format);
    case (format)
      HARQ_FMT_6BIT: return 6;
      HARQ_FMT_4BIT: return 4;
      default: return SOFT_W;
    endcase
  endfunction

  // top code T of a companded curve
  function automatic int harq_top_code(input int unsigned curve);
    return (1 << (harq_code_w(HARQ_FMT_W'(curve + 1)) - 1)) - 1;
  endfunction

  // bytes B(L) of a column of L positions, a shift and one add per format
  function automatic logic [LANE_COUNT_W-1:0] harq_column_bytes(
      input logic [HARQ_FMT_W-1:0] format, input logic [LANE_COUNT_W-1:0] lanes);
    case (format)
      HARQ_FMT_6BIT: return lanes - (lanes >> 2);
      HARQ_FMT_4BIT: return (lanes + 1'b1) >> 1;
      default: return lanes;
    endcase
  endfunction

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic core;
    logic bank;
    logic harq;
    logic first;
    logic [HARQ_PID_W-1:0] pid;
    logic [BLOCK_W-1:0] block;
    logic [ZC_W-1:0] zc;
    logic [N_W-1:0] ncb;
    logic [K_W-1:0] k_prime;
    logic [K_W-1:0] k;
    logic [HARQ_FMT_W-1:0] format;
    logic [N_W-1:0] block_bytes;
  } harq_block_t;

  typedef struct packed {
    harq_block_t info;
    logic [AXI_ADDR_W-1:0] region;
  } harq_pass_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [ZC_W-1:0] zc;
    logic [N_W-1:0] ncb;
    logic [HARQ_FMT_W-1:0] format;
    logic [AXI_ADDR_W-1:0] region;
  } harq_read_t;

  typedef struct packed {
    logic [COL_W-1:0] top_col;
    logic [MAX_COLS-1:0] written;
  } harq_loaded_t;

endpackage
