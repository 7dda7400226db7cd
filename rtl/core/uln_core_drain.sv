module uln_core_drain
  import uln_pkg::*;
  import uln_core_pkg::*;
#(
    parameter int unsigned LANES = 384
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic halt,
    input logic bg2,

    input logic rec_valid,
    input layer_rec_t rec,

    input logic res_valid,
    input logic [LANES-1:0][CM_MAG_W-1:0] res_min1,
    input logic [LANES-1:0][CM_MAG_W-1:0] res_min2,
    input logic [LANES-1:0][RANK_W-1:0] res_idx,
    input logic [LANES-1:0] res_parity,

    output logic info_rd_en,
    output logic [READ_INDEX_W-1:0] info_rd_index,
    input edge_info_t info_rd_data,

    output logic q_rd_en,
    output logic [Q_SLOT_W-1:0] q_rd_slot,
    input logic [LANES-1:0][Q_W:0] q_rd_data,

    output logic slot_free_valid,
    output logic [Q_SLOT_W-1:0] slot_free,
    output logic credit_return,

    output logic early_valid,
    output upd_tag_t early_tag,
    output logic out_valid,
    output upd_tag_t out_tag,
    output logic [LANES-1:0][APP_W-1:0] out_app,
    output logic [LANES-1:0] out_r_sign,
    output logic [LANES-1:0] out_hd,
    output logic [LANES-1:0] out_old_hd
);

  localparam int unsigned REC_COUNT_W = $clog2(RESULT_DEPTH + 1);
  localparam int unsigned RES_PTR_W = (RESULT_DEPTH > 1) ? $clog2(RESULT_DEPTH) : 1;
  localparam int unsigned UPD_LATENCY = 2;

  typedef struct packed {
    logic [LANES-1:0][CM_MAG_W-1:0] min1;
    logic [LANES-1:0][CM_MAG_W-1:0] min2;
    logic [LANES-1:0][RANK_W-1:0] idx;
    logic [LANES-1:0] parity;
  } result_t;

  typedef struct packed {
    logic first;
    logic last;
    logic attempt_last;
    logic [ITER_W-1:0] sweep;
  } position_t;

  // layers read completely, waiting for the drain
  logic rec_head_valid;
  layer_rec_t rec_head;
  logic [REC_COUNT_W-1:0] rec_count;
  logic rec_pop;
  logic rec_push_q1;
  logic rec_push_q2;

  // the result queue credits bound the record fifo
  /* verilator lint_off PINCONNECTEMPTY */
  uln_fifo #(
      .WIDTH($bits(layer_rec_t)),
      .DEPTH(RESULT_DEPTH)
  ) u_rec_fifo (
      .clk(clk),
      .rst_n(rst_n && !flush),
      .push_valid(rec_valid),
      .push_ready(),
      .push_data(rec),
      .pop_valid(rec_head_valid),
      .pop_ready(rec_pop),
      .pop_data(rec_head),
      .count(rec_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      rec_push_q1 <= 1'b0;
      rec_push_q2 <= 1'b0;
    end else begin
      rec_push_q1 <= rec_valid;
      rec_push_q2 <= rec_push_q1;
    end
  end

  // position sequencer
  // a start three cycles after the layer's last read would read the result queue in the cycle
  // the result is written, so that one cycle is skipped
  logic running;
  logic [RANK_W-1:0] remaining;
  logic [READ_INDEX_W-1:0] index;
  /* verilator lint_off UNUSEDSIGNAL */
  layer_rec_t current;
  /* verilator lint_on UNUSEDSIGNAL */
  logic start;
  logic emit;
  logic d1_valid;
  logic [READ_INDEX_W-1:0] d1_index;
  position_t d1_pos;
  logic [RANK_W-1:0] start_degree;

  assign start_degree = rom_degree(bg2, rec_head.layer);
  assign start = !halt && rec_head_valid && !running
      && !(rec_push_q2 && rec_count == REC_COUNT_W'(1));
  assign rec_pop = start;
  assign emit = running || start;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      running   <= 1'b0;
      remaining <= '0;
      d1_valid  <= 1'b0;
    end else begin
      d1_valid <= emit && !halt;
      if (start) begin
        running   <= (start_degree != RANK_W'(1));
        remaining <= start_degree - 1'b1;
      end else if (running) begin
        running   <= (remaining != RANK_W'(1)) && !halt;
        remaining <= remaining - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      current <= rec_head;
      index <= READ_INDEX_W'(rom_edge_base(bg2, rec_head.layer)) + 1'b1;
      d1_index <= READ_INDEX_W'(rom_edge_base(bg2, rec_head.layer));
      d1_pos <= '{
          first: 1'b1,
          last: (start_degree == RANK_W'(1)),
          attempt_last: rec_head.attempt_last,
          sweep: rec_head.sweep
      };
    end else begin
      index <= index + 1'b1;
      d1_index <= index;
      d1_pos <= '{
          first: 1'b0,
          last: (remaining == RANK_W'(1)),
          attempt_last: current.attempt_last,
          sweep: current.sweep
      };
    end
  end

  // edge information
  logic d2_valid;
  position_t d2_pos;

  assign info_rd_en = d1_valid;
  assign info_rd_index = d1_index;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      d2_valid <= 1'b0;
    end else begin
      d2_valid <= d1_valid;
    end
  end

  always_ff @(posedge clk) begin
    d2_pos <= d1_pos;
  end

  // q read, slot release and result queue read
  logic d3_valid;
  position_t d3_pos;
  // the slot has been used by now
  /* verilator lint_off UNUSEDSIGNAL */
  edge_info_t d3_info;
  /* verilator lint_on UNUSEDSIGNAL */

  assign q_rd_en = d2_valid;
  assign q_rd_slot = info_rd_data.slot;
  assign slot_free_valid = d2_valid;
  assign slot_free = info_rd_data.slot;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      d3_valid <= 1'b0;
    end else begin
      d3_valid <= d2_valid;
    end
  end

  always_ff @(posedge clk) begin
    d3_pos  <= d2_pos;
    d3_info <= info_rd_data;
  end

  // latched results
  logic [RES_PTR_W-1:0] res_wr_ptr;
  logic [RES_PTR_W-1:0] res_rd_ptr;
  logic [REC_COUNT_W-1:0] res_count;
  logic res_take;
  result_t res_in;
  result_t res_ram_data;
  result_t res_now;
  result_t res_hold;

  assign res_in = '{min1: res_min1, min2: res_min2, idx: res_idx, parity: res_parity};
  assign res_take = d3_valid && d3_pos.first;
  assign credit_return = res_take;

  // The few latched results are kept in flops. Behind the RAM wrapper a full-width result would
  // map to a register-file macro per 46 bits, whose shared read enable cannot be met at 384 lanes.
  result_t res_store[RESULT_DEPTH];

  always_ff @(posedge clk) begin
    if (res_valid) begin
      res_store[res_wr_ptr] <= res_in;
    end
  end

  // a read of the entry being written returns the old one
  always_ff @(posedge clk) begin
    if (d2_valid && d2_pos.first) begin
      res_ram_data <= res_store[res_rd_ptr];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      res_wr_ptr <= '0;
      res_rd_ptr <= '0;
      res_count  <= '0;
    end else begin
      if (res_valid) begin
        res_wr_ptr <= next_ptr(res_wr_ptr);
      end
      if (res_take) begin
        res_rd_ptr <= next_ptr(res_rd_ptr);
      end
      if (res_valid && !res_take) begin
        res_count <= res_count + 1'b1;
      end else if (res_take && !res_valid) begin
        res_count <= res_count - 1'b1;
      end
    end
  end

  // the result arriving in this very cycle has not reached the ram yet
  assign res_now = (res_count == '0) ? res_in : res_ram_data;

  always_ff @(posedge clk) begin
    if (res_take) begin
      res_hold <= res_now;
    end
  end

  // message update
  result_t upd_res;
  upd_tag_t upd_tag;
  logic [LANES-1:0][Q_W-1:0] upd_q;
  logic [LANES-1:0] old_hd_q1;

  assign upd_res = d3_pos.first ? res_now : res_hold;
  assign upd_tag = '{
          col: d3_info.col,
          edge_id: d3_info.edge_id,
          shift: d3_info.shift,
          first: d3_pos.first,
          last: d3_pos.last,
          attempt_last: d3_pos.attempt_last,
          sweep: d3_pos.sweep
      };

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      upd_q[lane] = q_rd_data[lane][Q_W-1:0];
    end
  end

  uln_cnu_upd #(
      .LANES(LANES),
      .TAG_W($bits(upd_tag_t)),
      .UPD_LATENCY(UPD_LATENCY)
  ) u_upd (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(d3_valid),
      .in_q(upd_q),
      .in_edge(d3_info.rank),
      .in_min1(upd_res.min1),
      .in_min2(upd_res.min2),
      .in_idx(upd_res.idx),
      .in_parity(upd_res.parity),
      .in_tag(upd_tag),
      .early_valid(early_valid),
      .early_tag(early_tag),
      .out_valid(out_valid),
      .out_app(out_app),
      .out_r_sign(out_r_sign),
      .out_hd(out_hd),
      .out_tag(out_tag)
  );

  // hard decision as read, alongside the update
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      old_hd_q1[lane] <= q_rd_data[lane][Q_W];
    end
    out_old_hd <= old_hd_q1;
  end


  function automatic logic [RES_PTR_W-1:0] next_ptr(input logic [RES_PTR_W-1:0] ptr);
    if (ptr == RES_PTR_W'(RESULT_DEPTH - 1)) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

endmodule
