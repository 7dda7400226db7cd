module uln_formal_core_issue
  import uln_pkg::*;
  import uln_core_pkg::*;
#(
    parameter int unsigned LANES = 2,
    parameter int unsigned COLS_USED = 4,
    localparam int unsigned COL_SEL_W = $clog2(COLS_USED)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic halt,
    input logic halt_at_layer,
    input logic squash,
    input logic in_valid,
    input read_entry_t in_entry,
    input logic [LANES-1:0][SOFT_W-1:0] chan_rd_data,
    input logic [LANES-1:0] sign_rd_data,
    input logic [LANES-1:0][CM_W-2:0] cm_rd_data,
    input logic wr_early_valid,
    input logic [COL_W-1:0] wr_early_col,
    input logic [EDGE_W-1:0] wr_edge,
    input logic [LANES-1:0][APP_W-1:0] wr_app,
    input logic [LANES-1:0] wr_sign,
    input logic slot_free_valid,
    input logic [Q_SLOT_W-1:0] slot_free,
    input logic credit_return
);

  localparam int unsigned COUNT_W = 8;

  logic wr_valid;
  logic [COL_W-1:0] wr_col;

  logic in_ready;
  logic chan_rd_en;
  logic chan_rd_take;
  logic [COL_W-1:0] chan_rd_col;
  logic chan_rd_written;
  logic [N_W-1:0] chan_rd_lo;
  logic [N_W-1:0] chan_rd_hi;
  logic app_rd_en;
  logic [COL_W-1:0] app_rd_col;
  logic [LANES-1:0][APP_W-1:0] app_rd_data;
  logic sign_rd_en;
  logic [EDGE_W-1:0] sign_rd_edge;
  logic cm_rd_en;
  logic [LAYER_W-1:0] cm_rd_layer;
  logic info_wr_en;
  logic [READ_INDEX_W-1:0] info_wr_index;
  edge_info_t info_wr_data;
  logic rec_valid;
  layer_rec_t rec;
  logic shift_valid;
  logic [LANES-1:0][APP_W-1:0] shift_data;
  logic [ZC_W-1:0] shift_amount;
  shift_tag_t shift_tag;
  logic [LANES-1:0][CH_LLR_W-1:0] r_old;
  logic fired;
  logic fired_first;
  logic fired_later_sweep;
  logic layer_open;
  logic [MAX_COLS-1:0] pending;

  uln_core_issue #(
      .LANES(LANES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .halt(halt),
      .halt_at_layer(halt_at_layer),
      .squash(squash),
      .in_valid(in_valid),
      .in_entry(in_entry),
      .in_ready(in_ready),
      .chan_rd_en(chan_rd_en),
      .chan_rd_take(chan_rd_take),
      .chan_rd_col(chan_rd_col),
      .chan_rd_written(chan_rd_written),
      .chan_rd_lo(chan_rd_lo),
      .chan_rd_hi(chan_rd_hi),
      .chan_rd_data(chan_rd_data),
      .app_rd_en(app_rd_en),
      .app_rd_col(app_rd_col),
      .app_rd_data(app_rd_data),
      .sign_rd_en(sign_rd_en),
      .sign_rd_edge(sign_rd_edge),
      .sign_rd_data(sign_rd_data),
      .cm_rd_en(cm_rd_en),
      .cm_rd_layer(cm_rd_layer),
      .cm_rd_data(cm_rd_data),
      .info_wr_en(info_wr_en),
      .info_wr_index(info_wr_index),
      .info_wr_data(info_wr_data),
      .wr_valid(wr_valid),
      .wr_col(wr_col),
      .wr_edge(wr_edge),
      .wr_app(wr_app),
      .wr_sign(wr_sign),
      .slot_free_valid(slot_free_valid),
      .slot_free(slot_free),
      .credit_return(credit_return),
      .rec_valid(rec_valid),
      .rec(rec),
      .shift_valid(shift_valid),
      .shift_data(shift_data),
      .shift_amount(shift_amount),
      .shift_tag(shift_tag),
      .r_old(r_old),
      .fired(fired),
      .fired_first(fired_first),
      .fired_later_sweep(fired_later_sweep),
      .layer_open(layer_open),
      .pending(pending)
  );

  // app memory as the core builds it, cut down to the columns in use
  // The memory takes its write enable and address a cycle ahead, and the issue sees the same write
  // registered, as in the core.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_valid <= 1'b0;
    end else begin
      wr_valid <= wr_early_valid;
    end
  end

  always_ff @(posedge clk) begin
    wr_col <= wr_early_col;
  end

  uln_ram_1r1w #(
      .WIDTH (LANES * APP_W),
      .DEPTH (COLS_USED),
      .WR_REG(1'b1)
  ) u_app_ram (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(app_rd_en),
      .rd_addr(app_rd_col[COL_SEL_W-1:0]),
      .rd_data(app_rd_data),
      .wr_en(wr_early_valid),
      .wr_addr(wr_early_col[COL_SEL_W-1:0]),
      .wr_data(wr_app)
  );

  // reset for one cycle
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    reset_seen <= 1'b1;
  end

  // reads in flight and column values
  logic [COLS_USED-1:0] in_flight;
  logic [COLS_USED-1:0] holds_value;
  logic [LANES-1:0][APP_W-1:0] app_value[COLS_USED];
  logic [COUNT_W-1:0] slots_taken;
  logic [COUNT_W-1:0] layers_open;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      in_flight   <= '0;
      holds_value <= '0;
    end else begin
      if (wr_valid) begin
        in_flight[wr_col[COL_SEL_W-1:0]]   <= 1'b0;
        holds_value[wr_col[COL_SEL_W-1:0]] <= 1'b1;
      end
      if (fired) begin
        in_flight[app_rd_col[COL_SEL_W-1:0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid) begin
      app_value[wr_col[COL_SEL_W-1:0]] <= wr_app;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      slots_taken <= '0;
      layers_open <= '0;
    end else begin
      slots_taken <= slots_taken + COUNT_W'(fired) - COUNT_W'(slot_free_valid);
      layers_open <= layers_open + COUNT_W'(fired_first) - COUNT_W'(credit_return);
    end
  end

  // writes from the pipeline, one per column read in any order
  always_comb begin
    assume (rst_n == reset_seen);
    if (in_valid) begin
      assume (in_entry.col < COL_W'(COLS_USED));
    end
    if (wr_valid) begin
      assume (wr_col < COL_W'(COLS_USED));
      assume (in_flight[wr_col[COL_SEL_W-1:0]]);
    end
    if (slot_free_valid) begin
      assume (slots_taken != '0);
    end
    if (credit_return) begin
      assume (layers_open != '0);
    end
  end

  // expected read value
  logic check_value;
  logic [LANES-1:0][APP_W-1:0] expected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_value <= 1'b0;
    end else begin
      check_value <= app_rd_en && !flush && (holds_value[app_rd_col[COL_SEL_W-1:0]]
          || (wr_valid && wr_col == app_rd_col));
    end
  end

  always_ff @(posedge clk) begin
    if (app_rd_en) begin
      expected <= (wr_valid && wr_col == app_rd_col) ? wr_app : app_value[app_rd_col[COL_SEL_W-1:0]];
    end
  end

  always_comb begin
    if (rst_n) begin
      if (fired) begin
        assert (!in_flight[app_rd_col[COL_SEL_W-1:0]] || (wr_valid && wr_col == app_rd_col));
      end
      if (shift_valid && check_value) begin
        assert (shift_data == expected);
      end
    end
  end

endmodule
