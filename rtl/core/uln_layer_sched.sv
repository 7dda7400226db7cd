module uln_layer_sched
  import uln_pkg::*;
  import uln_core_pkg::*;
  import uln_code_rom_pkg::*;
#(
    parameter int unsigned LANES = 384
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic flush,
    input logic bg2,
    input logic [SET_W-1:0] set_idx,
    input logic [ZC_W-1:0] zc,
    input logic [3:0] zc_a,
    input logic [2:0] zc_j,
    input logic [K_W-1:0] k_prime,
    input logic [K_W-1:0] k,
    input logic [LAYER_W-1:0] last_layer,
    input logic [ITER_W-1:0] max_iter,
    input logic [MAX_COLS-1:0] written,
    output logic out_valid,
    output read_entry_t out_entry,
    input logic out_ready
);

  // shifts and fill bounds are kept at the lane count's widths up to the output, which widens them
  localparam int unsigned SHIFT_W = shift_width(LANES);
  localparam int unsigned FILL_W = fill_width(LANES);

  // A raw shift is below 2^SHIFT_W and a is at least 2, so SHIFT_W - 1 subtraction stages give the
  // quotient. The fill bounds are worked out over the first three of them.
  localparam int unsigned MOD_STEPS = (SHIFT_W > 4) ? SHIFT_W - 1 : 3;
  localparam int unsigned STAGES = MOD_STEPS + 6;

  // the queue keeps the same six entries beyond the pipeline at every lane count
  localparam int unsigned FIFO_DEPTH = STAGES + 6;
  localparam int unsigned COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned DIV_W = 12;
  localparam int unsigned POS_W = 16;

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_FIND,
    WALK_LOAD,
    WALK_RUN
  } walk_state_e;

  // queued read
  // The queue keeps only what the walk and the shift pipeline work out. The column, rank, write
  // index and layer are table lookups on the edge, made again at the queue output.
  typedef struct packed {
    logic [EDGE_W-1:0] edge_id;
    logic [SHIFT_W-1:0] shift;
    logic [SHIFT_W-1:0] rotate;
    logic use_app;
    logic written;
    logic [FILL_W-1:0] fill_lo;
    logic [FILL_W-1:0] fill_hi;
    logic first;
    logic last;
    logic attempt_last;
    logic [ITER_W-1:0] sweep;
  } queued_t;

  typedef struct packed {
    queued_t entry;
    logic [COL_W-1:0] col;
    logic [READ_INDEX_W-1:0] index;
    logic [SHIFT_W-1:0] raw;
    logic [SHIFT_W-1:0] rest;
    logic [SHIFT_W-1:0] low;
    logic [10:0] part_lo;
    logic [10:0] part_hi;
    logic [POS_W-1:0] col_pos;
    logic signed [POS_W:0] fill_lo;
    logic signed [POS_W:0] fill_hi;
    logic signed [SHIFT_W:0] diff;
  } stage_t;

  // shift coefficients reduced to the lifting sizes this build runs
  // Every Zc of a set that fits LANES divides the largest one that fits, so a coefficient taken
  // modulo that size still gives the same shift. Sets with no fitting Zc read as zero. At 384 lanes
  // the table is the generated one, and at reduced lane counts it maps to far fewer cells.
  localparam int unsigned SETS = 1 << SET_W;
  localparam int unsigned SPAN[SETS] = '{
      set_span(0),
      set_span(1),
      set_span(2),
      set_span(3),
      set_span(4),
      set_span(5),
      set_span(6),
      set_span(7)
  };

  logic [SHIFT_W-1:0] bg1_shift[uln_code_rom_pkg::BG1_EDGES][SETS];
  logic [SHIFT_W-1:0] bg2_shift[uln_code_rom_pkg::BG2_EDGES][SETS];

  for (genvar set = 0; set < SETS; set++) begin : g_set
    for (genvar edge_id = 0; edge_id < uln_code_rom_pkg::BG1_EDGES; edge_id++) begin : g_bg1
      assign bg1_shift[edge_id][set] = (SPAN[set] == 0) ? '0
          : SHIFT_W'(int'(BG1_EDGE_SHIFT[edge_id][set]) % SPAN[set]);
    end
    for (genvar edge_id = 0; edge_id < uln_code_rom_pkg::BG2_EDGES; edge_id++) begin : g_bg2
      assign bg2_shift[edge_id][set] = (SPAN[set] == 0) ? '0
          : SHIFT_W'(int'(BG2_EDGE_SHIFT[edge_id][set]) % SPAN[set]);
    end
  end

  // layer of each edge, the last layer whose first edge is not above it
  logic [LAYER_W-1:0] bg1_edge_layer[uln_code_rom_pkg::BG1_EDGES];
  logic [LAYER_W-1:0] bg2_edge_layer[uln_code_rom_pkg::BG2_EDGES];

  for (genvar edge_id = 0; edge_id < uln_code_rom_pkg::BG1_EDGES; edge_id++) begin : g_bg1_layer
    assign bg1_edge_layer[edge_id] = LAYER_W'(layer_of_edge(1'b0, edge_id));
  end
  for (genvar edge_id = 0; edge_id < uln_code_rom_pkg::BG2_EDGES; edge_id++) begin : g_bg2_layer
    assign bg2_edge_layer[edge_id] = LAYER_W'(layer_of_edge(1'b1, edge_id));
  end

  walk_state_e state;
  logic [MAX_ROWS-1:0] active;
  logic from_start;
  logic [LAYER_W-1:0] pos;
  logic [LAYER_W-1:0] next_pos;
  logic next_wrap;
  logic next_fresh;
  logic [LAYER_W-1:0] found_pos;
  logic found_wrap;
  logic [RANK_W-1:0] degree;
  logic [READ_INDEX_W-1:0] index;
  logic [RANK_W-1:0] read_pos;
  logic [ITER_W-1:0] sweep;
  logic [COUNT_W-1:0] outstanding;
  logic emit;
  logic advance;
  logic final_layer;
  logic fifo_pop;
  logic [MAX_COLS-1:0] seen;
  logic [SHIFT_W-1:0] rotation[MAX_COLS];
  stage_t stage[STAGES];
  logic [STAGES-1:0] stage_valid;
  logic [MAX_ROWS-1:0] active_next;

  // active order positions
  always_comb begin
    for (int p = 0; p < MAX_ROWS; p++) begin
      if (bg2) begin
        active_next[p] = (p < BG2_ROWS) && (BG2_ORDER[p] <= last_layer);
      end else begin
        active_next[p] = (BG1_ORDER[p] <= last_layer);
      end
    end
  end

  // next active position after pos, or the first one of the next sweep
  always_comb begin
    logic [MAX_ROWS-1:0] above;
    logic hit;
    found_pos = '0;
    found_wrap = 1'b1;
    hit = 1'b0;
    for (int p = 0; p < MAX_ROWS; p++) begin
      above[p] = from_start || (p > int'(pos));
    end
    for (int p = MAX_ROWS - 1; p >= 0; p--) begin
      if (active[p] && above[p]) begin
        found_pos = LAYER_W'(p);
        hit = 1'b1;
      end
    end
    if (hit) begin
      found_wrap = from_start;
    end else begin
      for (int p = MAX_ROWS - 1; p >= 0; p--) begin
        if (active[p]) begin
          found_pos = LAYER_W'(p);
        end
      end
    end
  end

  assign final_layer = next_wrap && (sweep == max_iter);
  assign emit = (state == WALK_RUN) && (outstanding < COUNT_W'(FIFO_DEPTH))
      && !(read_pos == degree - 1'b1 && !next_fresh);
  assign advance = emit && (read_pos == degree - 1'b1);

  // layer walk
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state <= WALK_IDLE;
      active <= '0;
      from_start <= 1'b0;
      pos <= '0;
      next_pos <= '0;
      next_wrap <= 1'b0;
      next_fresh <= 1'b0;
      degree <= '0;
      index <= '0;
      read_pos <= '0;
      sweep <= '0;
    end else begin
      next_pos   <= found_pos;
      next_wrap  <= found_wrap;
      next_fresh <= !(state == WALK_LOAD || advance || start);
      case (state)
        WALK_IDLE: begin
          if (start) begin
            active <= active_next;
            from_start <= 1'b1;
            sweep <= ITER_W'(1);
            state <= WALK_FIND;
          end
        end
        WALK_FIND: begin
          state <= WALK_LOAD;
        end
        WALK_LOAD: begin
          from_start <= 1'b0;
          pos <= next_pos;
          degree <= rom_order_degree(bg2, next_pos);
          index <= READ_INDEX_W'(rom_order_base(bg2, next_pos));
          read_pos <= '0;
          state <= WALK_RUN;
        end
        default: begin
          if (emit) begin
            read_pos <= read_pos + 1'b1;
            index <= index + 1'b1;
          end
          if (advance) begin
            if (final_layer) begin
              state <= WALK_IDLE;
            end else begin
              pos <= next_pos;
              degree <= rom_order_degree(bg2, next_pos);
              index <= READ_INDEX_W'(rom_order_base(bg2, next_pos));
              read_pos <= '0;
              sweep <= sweep + ITER_W'(next_wrap);
            end
          end
        end
      endcase
    end
  end

  // entries in the pipeline and the fifo
  assign fifo_pop = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      outstanding <= '0;
    end else if (emit && !fifo_pop) begin
      outstanding <= outstanding + 1'b1;
    end else if (fifo_pop && !emit) begin
      outstanding <= outstanding - 1'b1;
    end
  end

  // pipeline valid bits
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES-2:0], emit};
    end
  end

  // walk output
  always_ff @(posedge clk) begin
    stage[0].entry <= '0;
    stage[0].entry.first <= (read_pos == '0);
    stage[0].entry.last <= (read_pos == degree - 1'b1);
    stage[0].entry.attempt_last <= (read_pos == degree - 1'b1) && final_layer;
    stage[0].entry.sweep <= sweep;
    stage[0].index <= index;
  end

  // read edge, then its column and raw shift
  always_ff @(posedge clk) begin
    stage[1] <= stage[0];
    stage[1].entry.edge_id <= rom_read_edge(bg2, stage[0].index);
  end

  always_ff @(posedge clk) begin
    stage[2] <= stage[1];
    stage[2].col <= rom_edge_col(bg2, stage[1].entry.edge_id);
    stage[2].raw <= bg2 ? bg2_shift[BG2_EDGE_W'(stage[1].entry.edge_id)][set_idx]
        : bg1_shift[stage[1].entry.edge_id][set_idx];
  end

  // split the raw shift at bit j and start the column position product
  always_ff @(posedge clk) begin
    logic [10:0] col_wide;
    col_wide = 11'(stage[2].col);
    stage[3] <= stage[2];
    stage[3].rest <= stage[2].raw >> zc_j;
    stage[3].low <= stage[2].raw & SHIFT_W'((9'd1 << zc_j) - 1'b1);
    stage[3].part_lo <= (zc_a[0] ? col_wide : '0) + (zc_a[1] ? col_wide << 1 : '0);
    stage[3].part_hi <= (zc_a[2] ? col_wide << 2 : '0) + (zc_a[3] ? col_wide << 3 : '0);
    stage[3].entry.written <= written[stage[2].col];
  end

  // raw shift modulo a by restoring subtraction, one multiple of a per stage
  for (genvar step = 0; step < MOD_STEPS; step++) begin : g_mod
    localparam int unsigned SHIFT_AMOUNT = MOD_STEPS - 1 - step;
    always_ff @(posedge clk) begin
      logic [DIV_W-1:0] multiple;
      multiple = DIV_W'(zc_a) << SHIFT_AMOUNT;
      stage[4+step] <= stage[3+step];
      if (DIV_W'(stage[3+step].rest) >= multiple) begin
        stage[4+step].rest <= SHIFT_W'(DIV_W'(stage[3+step].rest) - multiple);
      end
      if (step == 0) begin
        stage[4+step].col_pos <= POS_W'(stage[3+step].part_lo + stage[3+step].part_hi);
      end
      if (step == 1) begin
        stage[4+step].fill_lo <= $signed(
            {3'b000, k_prime}
        ) - $signed(
            {1'b0, stage[3+step].col_pos << zc_j}
        );
        stage[4+step].fill_hi <= $signed(
            {3'b000, k}
        ) - $signed(
            {1'b0, stage[3+step].col_pos << zc_j}
        );
      end
      if (step == 2) begin
        stage[4+step].entry.fill_lo <= sat_lanes(stage[3+step].fill_lo);
        stage[4+step].entry.fill_hi <= sat_lanes(stage[3+step].fill_hi);
      end
    end
  end

  // reduced shift, then the difference to the rotation the column is stored with
  always_ff @(posedge clk) begin
    stage[MOD_STEPS+4] <= stage[MOD_STEPS+3];
    stage[MOD_STEPS+4].entry.shift <= SHIFT_W'((stage[MOD_STEPS+3].rest << zc_j)
                                             | stage[MOD_STEPS+3].low);
  end

  always_ff @(posedge clk) begin
    logic [COL_W-1:0] col;
    col = stage[MOD_STEPS+4].col;
    stage[MOD_STEPS+5] <= stage[MOD_STEPS+4];
    stage[MOD_STEPS+5].entry.use_app <= seen[col];
    stage[MOD_STEPS+5].diff <= $signed(
        {1'b0, stage[MOD_STEPS+4].entry.shift}
    ) - $signed(
        {1'b0, seen[col] ? rotation[col] : SHIFT_W'(0)}
    );
  end

  // rotation the column will carry once this entry's layer writes it
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      seen <= '0;
    end else if (stage_valid[MOD_STEPS+4]) begin
      seen[stage[MOD_STEPS+4].col] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[MOD_STEPS+4]) begin
      rotation[stage[MOD_STEPS+4].col] <= stage[MOD_STEPS+4].entry.shift;
    end
  end

  // wrap the difference into 0..zc-1 and queue the entry
  queued_t fifo_in;
  queued_t fifo_out;

  always_comb begin
    fifo_in = stage[STAGES-1].entry;
    fifo_in.rotate = (stage[STAGES-1].diff < 0) ?
        SHIFT_W'(stage[STAGES-1].diff + $signed({1'b0, zc})) : SHIFT_W'(stage[STAGES-1].diff);
  end

  // the credit count bounds the fifo, so its level and push ready are not needed
  /* verilator lint_off PINCONNECTEMPTY */
  uln_fifo #(
      .WIDTH($bits(queued_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n && !flush),
      .push_valid(stage_valid[STAGES-1]),
      .push_ready(),
      .push_data(fifo_in),
      .pop_valid(out_valid),
      .pop_ready(out_ready),
      .pop_data(fifo_out),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // edge tables at the queue output
  always_comb begin
    out_entry = '0;
    out_entry.layer = bg2 ? bg2_edge_layer[BG2_EDGE_W'(fifo_out.edge_id)]
        : bg1_edge_layer[fifo_out.edge_id];
    out_entry.edge_id = fifo_out.edge_id;
    out_entry.write_index = rom_edge_write_index(bg2, fifo_out.edge_id);
    out_entry.rank = rom_edge_rank(bg2, fifo_out.edge_id);
    out_entry.col = rom_edge_col(bg2, fifo_out.edge_id);
    out_entry.shift = ZC_W'(fifo_out.shift);
    out_entry.rotate = ZC_W'(fifo_out.rotate);
    out_entry.use_app = fifo_out.use_app;
    out_entry.written = fifo_out.written;
    out_entry.fill_lo = LANE_W'(fifo_out.fill_lo);
    out_entry.fill_hi = LANE_W'(fifo_out.fill_hi);
    out_entry.first_sweep = (fifo_out.sweep == ITER_W'(1));
    out_entry.first = fifo_out.first;
    out_entry.last = fifo_out.last;
    out_entry.attempt_last = fifo_out.attempt_last;
    out_entry.sweep = fifo_out.sweep;
  end

  function automatic int unsigned set_span(input int unsigned set);
    set_span = 0;
    for (int i = 0; i < NUM_LIFT; i++) begin
      if (int'(LIFT_SET[i]) == set && int'(LIFT_ZC[i]) <= LANES && int'(LIFT_ZC[i]) > set_span) begin
        set_span = int'(LIFT_ZC[i]);
      end
    end
  endfunction

  function automatic logic [FILL_W-1:0] sat_lanes(input logic signed [POS_W:0] value);
    if (value <= 0) begin
      return '0;
    end
    if (value >= $signed((POS_W + 1)'(LANES))) begin
      return FILL_W'(LANES);
    end
    return FILL_W'(value);
  endfunction

  function automatic int unsigned layer_of_edge(input bit second_graph, input int unsigned edge_id);
    layer_of_edge = 0;
    for (int layer = 0; layer < int'(second_graph ? BG2_LAYERS : BG1_LAYERS); layer++) begin
      if (int'(rom_edge_base(second_graph, LAYER_W'(layer))) <= int'(edge_id)) begin
        layer_of_edge = layer;
      end
    end
  endfunction

endmodule
