package uln_harq_pkg;
  import uln_pkg::*;

  // two channel banks in each of two cores
  localparam int unsigned BLOCKS_IN_FLIGHT = 4;
  localparam int unsigned IN_FLIGHT_W = $clog2(BLOCKS_IN_FLIGHT + 1);

  // lane counts up to LANES, and signed codeword offsets
  localparam int unsigned LANE_COUNT_W = ZC_W + 1;
  localparam int unsigned POS_W = N_W + 2;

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
  } harq_block_t;

  typedef struct packed {
    harq_block_t info;
    logic [AXI_ADDR_W-1:0] region;
  } harq_pass_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [ZC_W-1:0] zc;
    logic [N_W-1:0] ncb;
    logic [AXI_ADDR_W-1:0] region;
  } harq_read_t;

  typedef struct packed {
    logic [COL_W-1:0] top_col;
    logic [MAX_COLS-1:0] written;
  } harq_loaded_t;

endpackage
