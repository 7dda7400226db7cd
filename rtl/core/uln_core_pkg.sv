package uln_core_pkg;
  import uln_pkg::*;
  import uln_code_rom_pkg::*;

  localparam int unsigned RANK_W = 5;
  localparam int unsigned Q_SLOTS = SCHED_Q_SLOTS;
  localparam int unsigned Q_SLOT_W = $clog2(Q_SLOTS);
  localparam int unsigned RESULT_DEPTH = SCHED_RESULT_DEPTH;
  localparam int unsigned LANE_W = 9;
  localparam int unsigned SHIFTER_STAGES = 2;
  localparam int unsigned RESULT_COLS = BG1_INFO_COLS;
  localparam int unsigned RESULT_COL_W = 5;
  localparam int unsigned CRC_W = 24;
  localparam int unsigned READ_INDEX_W = 9;
  localparam int unsigned CM_W = 3 * CM_MAG_W + 1;
  localparam int unsigned BG2_EDGE_W = $clog2(uln_code_rom_pkg::BG2_EDGES);

  // widths that follow the lane count
  // A shift is below the largest lifting size that fits the lanes, and a fill bound is at most the
  // lane count.
  function automatic int unsigned shift_width(input int unsigned lanes);
    return (lanes > 1) ? $clog2(lanes) : 1;
  endfunction

  function automatic int unsigned fill_width(input int unsigned lanes);
    return $clog2(lanes + 1);
  endfunction

  // one column read as it leaves the layer scheduler
  typedef struct packed {
    logic [LAYER_W-1:0] layer;
    logic [EDGE_W-1:0] edge_id;
    logic [READ_INDEX_W-1:0] write_index;
    logic [RANK_W-1:0] rank;
    logic [COL_W-1:0] col;
    logic [ZC_W-1:0] shift;
    logic [ZC_W-1:0] rotate;
    logic use_app;
    logic written;
    logic [LANE_W-1:0] fill_lo;
    logic [LANE_W-1:0] fill_hi;
    logic first_sweep;
    logic first;
    logic last;
    logic attempt_last;
    logic [ITER_W-1:0] sweep;
  } read_entry_t;

  // layer waiting for its drain
  typedef struct packed {
    logic [LAYER_W-1:0] layer;
    logic [ITER_W-1:0] sweep;
    logic attempt_last;
  } layer_rec_t;

  // tag through the shifter
  typedef struct packed {
    logic unload;
    logic [Q_SLOT_W-1:0] slot;
    logic [LAYER_W-1:0] layer;
    logic [RANK_W-1:0] rank;
    logic first;
    logic last;
  } shift_tag_t;

  // tag through the minimum search
  typedef struct packed {
    logic [Q_SLOT_W-1:0] slot;
    logic [LAYER_W-1:0]  layer;
  } min_tag_t;

  // what the issue leaves for the drain of one edge
  typedef struct packed {
    logic [Q_SLOT_W-1:0] slot;
    logic [ZC_W-1:0] shift;
    logic [COL_W-1:0] col;
    logic [EDGE_W-1:0] edge_id;
    logic [RANK_W-1:0] rank;
  } edge_info_t;

  // tag through the update
  typedef struct packed {
    logic [COL_W-1:0] col;
    logic [EDGE_W-1:0] edge_id;
    logic [ZC_W-1:0] shift;
    logic first;
    logic last;
    logic attempt_last;
    logic [ITER_W-1:0] sweep;
  } upd_tag_t;

  // code table access by base graph
  function automatic logic [LAYER_W-1:0] rom_order(input logic bg2, input logic [LAYER_W-1:0] pos);
    return bg2 ? BG2_ORDER[pos] : BG1_ORDER[pos];
  endfunction

  function automatic logic [RANK_W-1:0] rom_order_degree(input logic bg2,
                                                         input logic [LAYER_W-1:0] pos);
    return bg2 ? BG2_ORDER_DEGREE[pos] : BG1_ORDER_DEGREE[pos];
  endfunction

  function automatic logic [EDGE_W-1:0] rom_order_base(input logic bg2,
                                                       input logic [LAYER_W-1:0] pos);
    return bg2 ? BG2_ORDER_BASE[pos] : BG1_ORDER_BASE[pos];
  endfunction

  function automatic logic [RANK_W-1:0] rom_degree(input logic bg2,
                                                   input logic [LAYER_W-1:0] layer);
    return bg2 ? BG2_DEGREE[layer] : BG1_DEGREE[layer];
  endfunction

  function automatic logic [EDGE_W-1:0] rom_edge_base(input logic bg2,
                                                      input logic [LAYER_W-1:0] layer);
    return bg2 ? BG2_EDGE_BASE[layer] : BG1_EDGE_BASE[layer];
  endfunction

  function automatic logic [EDGE_W-1:0] rom_read_edge(input logic bg2,
                                                      input logic [READ_INDEX_W-1:0] index);
    return bg2 ? BG2_READ_EDGE[BG2_EDGE_W'(index)] : BG1_READ_EDGE[index];
  endfunction

  function automatic logic [READ_INDEX_W-1:0] rom_edge_write_index(
      input logic bg2, input logic [EDGE_W-1:0] edge_id);
    return bg2 ? BG2_EDGE_WRITE_INDEX[BG2_EDGE_W'(edge_id)] : BG1_EDGE_WRITE_INDEX[edge_id];
  endfunction

  function automatic logic [COL_W-1:0] rom_edge_col(input logic bg2,
                                                    input logic [EDGE_W-1:0] edge_id);
    return bg2 ? BG2_EDGE_COL[BG2_EDGE_W'(edge_id)] : BG1_EDGE_COL[edge_id];
  endfunction

  function automatic logic [RANK_W-1:0] rom_edge_rank(input logic bg2,
                                                      input logic [EDGE_W-1:0] edge_id);
    return bg2 ? BG2_EDGE_RANK[BG2_EDGE_W'(edge_id)] : BG1_EDGE_RANK[edge_id];
  endfunction

endpackage
