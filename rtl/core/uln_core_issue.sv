module uln_core_issue
  import uln_pkg::*;
  import uln_core_pkg::*;
#(
    parameter int unsigned LANES = 384
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic halt,
    input logic halt_at_layer,
    input logic squash,

    input logic in_valid,
    // the shifts and fill bounds carry zeros above the widths of this lane count
    /* verilator lint_off UNUSEDSIGNAL */
    input read_entry_t in_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic in_ready,

    output logic chan_rd_en,
    output logic chan_rd_take,
    output logic [COL_W-1:0] chan_rd_col,
    output logic chan_rd_written,
    output logic [fill_width(LANES)-1:0] chan_rd_lo,
    output logic [fill_width(LANES)-1:0] chan_rd_hi,
    input logic [LANES-1:0][SOFT_W-1:0] chan_rd_data,

    output logic app_rd_en,
    output logic [COL_W-1:0] app_rd_col,
    input logic [LANES-1:0][APP_W-1:0] app_rd_data,

    output logic sign_rd_en,
    output logic [EDGE_W-1:0] sign_rd_edge,
    input logic [LANES-1:0] sign_rd_data,

    output logic cm_rd_en,
    output logic [LAYER_W-1:0] cm_rd_layer,
    input logic [LANES-1:0][CM_W-2:0] cm_rd_data,

    output logic info_wr_en,
    output logic [READ_INDEX_W-1:0] info_wr_index,
    output edge_info_t info_wr_data,

    input logic wr_valid,
    input logic [COL_W-1:0] wr_col,
    input logic [EDGE_W-1:0] wr_edge,
    input logic [LANES-1:0][APP_W-1:0] wr_app,
    input logic [LANES-1:0] wr_sign,

    input logic slot_free_valid,
    input logic [Q_SLOT_W-1:0] slot_free,
    input logic credit_return,

    output logic rec_valid,
    output layer_rec_t rec,

    output logic shift_valid,
    output logic [LANES-1:0][APP_W-1:0] shift_data,
    output logic [ZC_W-1:0] shift_amount,
    output shift_tag_t shift_tag,
    output logic [LANES-1:0][CH_LLR_W-1:0] r_old,

    output logic fired,
    output logic fired_first,
    output logic fired_later_sweep,
    output logic layer_open,
    output logic [MAX_COLS-1:0] pending
);

  localparam int unsigned CREDIT_W = $clog2(RESULT_DEPTH + 1);
  localparam int unsigned FREE_W = $clog2(Q_SLOTS + 1);
  localparam int unsigned DELAY = SHIFTER_STAGES - 1;
  localparam int unsigned SHIFT_W = shift_width(LANES);
  localparam int unsigned FILL_W = fill_width(LANES);

  // read entry cut to the widths of this lane count, because the core is synthesized unit by unit
  // and the zero upper bits would otherwise stay in every register here
  typedef struct packed {
    logic [LAYER_W-1:0] layer;
    logic [EDGE_W-1:0] edge_id;
    logic [READ_INDEX_W-1:0] write_index;
    logic [RANK_W-1:0] rank;
    logic [COL_W-1:0] col;
    logic [SHIFT_W-1:0] shift;
    logic [SHIFT_W-1:0] rotate;
    logic use_app;
    logic written;
    logic [FILL_W-1:0] fill_lo;
    logic [FILL_W-1:0] fill_hi;
    logic first_sweep;
    logic first;
    logic last;
    logic attempt_last;
    logic [ITER_W-1:0] sweep;
  } entry_t;

  entry_t pre;
  // the channel read fields are used only while the entry waits behind the candidate
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t cand;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pre_valid;
  logic cand_valid;
  logic cand_load;
  logic fire;
  logic issue;
  logic closing;
  logic forward;
  logic hazard;
  logic cand_pending;
  logic pre_forward;

  logic [Q_SLOT_W-1:0] free_list[Q_SLOTS];
  logic [Q_SLOT_W-1:0] free_head;
  logic [Q_SLOT_W-1:0] free_tail;
  logic [FREE_W-1:0] free_count;
  logic [CREDIT_W-1:0] credits;

  // candidate and the entry behind it
  assign forward = wr_valid && (wr_col == cand.col);
  assign hazard = cand_pending && !forward;
  assign fire = cand_valid && !halt && !squash && !(halt_at_layer && cand.first) && !hazard
      && (free_count != '0) && !(cand.first && credits == '0);

  // after a stop the open layer is read to its end so the minimum search sees it closed,
  // without a slot, scoreboard bit or credit because the flush drops all of it
  assign closing = cand_valid && squash && layer_open;
  assign issue = fire || closing;
  assign cand_load = issue || !cand_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      layer_open <= 1'b0;
    end else if (issue) begin
      layer_open <= !cand.last;
    end
  end
  assign in_ready = !pre_valid || cand_load;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      pre_valid  <= 1'b0;
      cand_valid <= 1'b0;
      chan_rd_en <= 1'b0;
    end else begin
      if (cand_load) begin
        cand_valid <= pre_valid;
      end
      if (in_ready) begin
        pre_valid  <= in_valid;
        chan_rd_en <= in_valid && !in_entry.use_app;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cand_load) begin
      cand <= pre;
    end
    if (in_ready) begin
      pre <= '{
          layer: in_entry.layer,
          edge_id: in_entry.edge_id,
          write_index: in_entry.write_index,
          rank: in_entry.rank,
          col: in_entry.col,
          shift: SHIFT_W'(in_entry.shift),
          rotate: SHIFT_W'(in_entry.rotate),
          use_app: in_entry.use_app,
          written: in_entry.written,
          fill_lo: FILL_W'(in_entry.fill_lo),
          fill_hi: FILL_W'(in_entry.fill_hi),
          first_sweep: in_entry.first_sweep,
          first: in_entry.first,
          last: in_entry.last,
          attempt_last: in_entry.attempt_last,
          sweep: in_entry.sweep
      };
    end
  end

  // The channel bank is read a cycle ahead, so that its data meets the APP read of the same
  // column. The entry behind the candidate is read in every cycle, and the word is taken only when
  // that entry moves up, because the issue decision is too late for the bank enables at 384 lanes.
  // A candidate that waits keeps the word taken when it moved up. The read enable is kept in its
  // own flop beside the entry.
  assign chan_rd_take = cand_load;
  assign chan_rd_col = pre.col;
  assign chan_rd_written = pre.written;
  assign chan_rd_lo = pre.fill_lo;
  assign chan_rd_hi = pre.fill_hi;

  // scoreboard
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      pending <= '0;
    end else begin
      if (wr_valid) begin
        pending[wr_col] <= 1'b0;
      end
      if (fire) begin
        pending[cand.col] <= 1'b1;
      end
    end
  end

  // The candidate's scoreboard bit is looked up a cycle early, for the entry behind it and for the
  // candidate itself, so the column select of the scoreboard stays off the path to the read enables.
  assign pre_forward = wr_valid && (wr_col == pre.col);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      cand_pending <= 1'b0;
    end else if (cand_load) begin
      cand_pending <= (pending[pre.col] && !pre_forward) || (fire && cand.col == pre.col);
    end else begin
      cand_pending <= pending[cand.col] && !forward;
    end
  end

  // free q slots
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      free_head  <= '0;
      free_tail  <= '0;
      free_count <= FREE_W'(Q_SLOTS);
      for (int slot = 0; slot < Q_SLOTS; slot++) begin
        free_list[slot] <= Q_SLOT_W'(slot);
      end
    end else begin
      if (fire) begin
        free_head <= free_head + 1'b1;
      end
      if (slot_free_valid) begin
        free_list[free_tail] <= slot_free;
        free_tail <= free_tail + 1'b1;
      end
      if (fire && !slot_free_valid) begin
        free_count <= free_count - 1'b1;
      end else if (slot_free_valid && !fire) begin
        free_count <= free_count + 1'b1;
      end
    end
  end

  // result queue credits, one per layer in flight
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      credits <= CREDIT_W'(RESULT_DEPTH);
    end else if (fire && cand.first && !credit_return) begin
      credits <= credits - 1'b1;
    end else if (credit_return && !(fire && cand.first)) begin
      credits <= credits + 1'b1;
    end
  end

  // memory reads of the candidate
  // The candidate is read in every cycle it waits, whether it fires or not, so that the read
  // enables come from the candidate flops and not from the fire logic. They drive tens of macro
  // pins at 384 lanes. The read stage uses the data only after an issue.
  assign app_rd_en = cand_valid && cand.use_app;
  assign app_rd_col = cand.col;
  assign sign_rd_en = cand_valid;
  assign sign_rd_edge = cand.edge_id;
  assign cm_rd_en = cand_valid;
  assign cm_rd_layer = cand.layer;

  assign info_wr_en = fire;
  assign info_wr_index = cand.write_index;
  assign info_wr_data = '{
          slot: free_list[free_head],
          shift: ZC_W'(cand.shift),
          col: cand.col,
          edge_id: cand.edge_id,
          rank: cand.rank
      };

  assign fired = fire;
  assign fired_first = fire && cand.first;
  assign fired_later_sweep = fire && !cand.first_sweep;

  // layer record once its last column is read
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      rec_valid <= 1'b0;
    end else begin
      rec_valid <= fire && cand.last;
    end
  end

  always_ff @(posedge clk) begin
    if (fire && cand.last) begin
      rec <= '{layer: cand.layer, sweep: cand.sweep, attempt_last: cand.attempt_last};
    end
  end

  // read stage
  logic read_valid;
  logic read_forward;
  logic read_sign_forward;
  logic read_use_app;
  logic read_first_sweep;
  logic [SHIFT_W-1:0] read_rotate;
  logic [RANK_W-1:0] read_rank;
  shift_tag_t read_tag;
  logic [LANES-1:0][APP_W-1:0] forward_app;
  logic [LANES-1:0] forward_sign;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      read_forward <= forward;
      read_sign_forward <= forward && (wr_edge == cand.edge_id);
      read_use_app <= cand.use_app;
      read_first_sweep <= cand.first_sweep;
      read_rotate <= cand.rotate;
      read_rank <= cand.rank;
      read_tag <= '{
          unload: 1'b0,
          slot: free_list[free_head],
          layer: cand.layer,
          rank: cand.rank,
          first: cand.first,
          last: cand.last
      };
    end
    if (issue && forward) begin
      forward_app  <= wr_app;
      forward_sign <= wr_sign;
    end
  end

  // shifter input
  assign shift_valid = read_valid;
  assign shift_amount = ZC_W'(read_rotate);
  assign shift_tag = read_tag;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (read_forward) begin
        shift_data[lane] = forward_app[lane];
      end else if (read_use_app) begin
        shift_data[lane] = app_rd_data[lane];
      end else begin
        shift_data[lane] = APP_W'($signed(chan_rd_data[lane]));
      end
    end
  end

  // old check message, zero in the first sweep of the attempt
  logic [LANES-1:0][CH_LLR_W-1:0] r_old_pipe[SHIFTER_STAGES];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [CM_MAG_W-1:0] min1;
      logic [CM_MAG_W-1:0] min2;
      logic [RANK_W-1:0] index;
      logic sign;
      {min1, min2, index} = cm_rd_data[lane];
      sign = read_sign_forward ? forward_sign[lane] : sign_rd_data[lane];
      if (read_first_sweep) begin
        r_old_pipe[0][lane] <= '0;
      end else begin
        r_old_pipe[0][lane] <= {sign, (read_rank == index) ? min2 : min1};
      end
    end
    for (int step = 1; step < SHIFTER_STAGES; step++) begin
      r_old_pipe[step] <= r_old_pipe[step-1];
    end
  end

  assign r_old = r_old_pipe[DELAY];

endmodule
