package uln_dma_pkg;
  import uln_pkg::*;

  // beat and page geometry
  localparam int unsigned LANE_W = $clog2(AXI_BYTES);
  localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - LANE_W;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned PAGE_BEAT_W = $clog2(PAGE_BYTES / AXI_BYTES);
  localparam int unsigned PAGE_W = BEAT_ADDR_W - PAGE_BEAT_W;
  localparam int unsigned REQ_BEATS_W = DMA_LEN_W - LANE_W + 1;

  // bursts
  localparam int unsigned MAX_BURST_BEATS = 64;
  localparam int unsigned BURST_LEN_W = $clog2(MAX_BURST_BEATS);
  localparam int unsigned MAX_OUTSTANDING = 32;
  localparam int unsigned OUTSTANDING_W = $clog2(MAX_OUTSTANDING + 1);

  // fixed AXI attributes
  localparam logic [2:0] AXI_SIZE = 3'(LANE_W);
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE = 4'b0011;
  localparam logic [2:0] AXI_PROT = 3'b000;

  // one burst of a request, as cut by the splitter
  typedef struct packed {
    logic [BEAT_ADDR_W-1:0] beat_addr;
    logic [BURST_LEN_W-1:0] len;
    logic [SLOT_W-1:0] slot;
    logic req_first;
    logic req_last;
    logic [LANE_W-1:0] start_lane;
    logic [LANE_W-1:0] end_lane;
    logic [BEAT_COUNT_W-1:0] tail_bytes;
    logic spill;
  } uln_dma_burst_t;

endpackage
