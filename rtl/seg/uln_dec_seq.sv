module uln_dec_seq
  import uln_pkg::*;
#(
    parameter int unsigned LANES = 384,
    parameter int unsigned NUM_CORES = 1
) (
    input logic clk,
    input logic rst_n,
    uln_blk_if.sink blk,
    input uln_job_t slot_job[MAX_JOB_SLOTS],
    input logic [MAX_JOB_SLOTS-1:0] kill,
    uln_fill_if.seq fill,
    uln_core_if.seq core[NUM_CORES],
    uln_cb_if.seq cb
);

  // queue levels and ready outputs stay open where credits or bank counts bound the queue
  /* verilator lint_off PINCONNECTEMPTY */

  localparam int unsigned CORE_ID_W = (DEC_CORES > 1) ? $clog2(DEC_CORES) : 1;
  localparam int unsigned ORDER_DEPTH = 8;
  localparam int unsigned PENDING_DEPTH = 2 * DEC_CORES;
  localparam int unsigned DECISION_DEPTH = 4;

  typedef enum logic [1:0] {
    BANK_FREE,
    BANK_FILLING,
    BANK_FULL,
    BANK_DECODING
  } bank_state_e;

  typedef struct packed {
    logic job_end;
    logic [SLOT_W-1:0] slot;
    logic [CORE_ID_W-1:0] core;
    logic dropped;
    uln_blk_params_t params;
    logic [7:0] end_status;
  } order_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    uln_blk_params_t   params;
  } pending_t;

  typedef struct packed {
    logic bank;
    logic [SLOT_W-1:0] slot;
    uln_blk_params_t params;
    logic [COL_W-1:0] top_col;
    logic [MAX_COLS-1:0] written;
  } loaded_t;

  typedef struct packed {
    logic job_end;
    logic [SLOT_W-1:0] slot;
    logic [CORE_ID_W-1:0] core;
    logic held;
    uln_blk_status_t status;
    uln_blk_params_t params;
    logic [7:0] end_status;
  } item_t;

  // core signals gathered into arrays, entries past NUM_CORES tied off
  logic [DEC_CORES-1:0] core_start_ready;
  logic [DEC_CORES-1:0] core_release;
  logic [DEC_CORES-1:0] core_release_id;
  logic [DEC_CORES-1:0] core_res_valid;
  logic [SLOT_W-1:0] core_res_slot[DEC_CORES];
  logic [BLOCK_W-1:0] core_res_block[DEC_CORES];
  uln_blk_status_t core_res_status[DEC_CORES];
  logic [LANES-1:0] core_res_data[DEC_CORES];

  bank_state_e bank_state[DEC_CORES][2];

  // token stage
  logic tok_valid;
  uln_tok_kind_e tok_kind;
  logic [SLOT_W-1:0] tok_slot;
  uln_blk_params_t tok_params;
  logic [31:0] tok_llr_offset;
  logic [31:0] tok_csi_offset;
  logic [7:0] tok_end_status;

  assign blk.ready = !tok_valid;

  always_ff @(posedge clk) begin
    if (blk.valid && blk.ready) begin
      tok_kind <= blk.kind;
      tok_slot <= blk.slot;
      tok_params <= blk.params;
      tok_llr_offset <= blk.llr_offset;
      tok_csi_offset <= blk.csi_offset;
      tok_end_status <= blk.end_status;
    end
  end

  // bank choice, the core with more free banks first, ties taken in turn
  logic [CORE_ID_W-1:0] turn;
  logic bank_found;
  logic [CORE_ID_W-1:0] pick_core;
  logic pick_bank;

  always_comb begin
    logic [1:0] free_count[DEC_CORES];
    logic found_two;
    int unsigned index;
    for (int c = 0; c < int'(DEC_CORES); c++) begin
      free_count[c] = 2'(bank_state[c][0] == BANK_FREE) + 2'(bank_state[c][1] == BANK_FREE);
    end
    bank_found = 1'b0;
    found_two  = 1'b0;
    pick_core  = '0;
    for (int offset = 0; offset < int'(NUM_CORES); offset++) begin
      index = int'(turn) + offset;
      if (index >= NUM_CORES) begin
        index = index - NUM_CORES;
      end
      if (!found_two && free_count[index] == 2'd2) begin
        found_two  = 1'b1;
        bank_found = 1'b1;
        pick_core  = CORE_ID_W'(index);
      end else if (!bank_found && free_count[index] != 2'd0) begin
        bank_found = 1'b1;
        pick_core  = CORE_ID_W'(index);
      end
    end
    pick_bank = (bank_state[pick_core][0] != BANK_FREE);
  end

  // order queue and fills in flight
  logic order_push;
  order_t order_in;
  logic order_push_ready;
  logic order_valid;
  logic order_pop;
  order_t order_head;

  logic pending_push;
  logic pending_push_ready;
  // a done pulse with nothing pending is caught by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic pending_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  pending_t pending_head;

  uln_fifo #(
      .WIDTH($bits(order_t)),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(order_push),
      .push_ready(order_push_ready),
      .push_data(order_in),
      .pop_valid(order_valid),
      .pop_ready(order_pop),
      .pop_data(order_head),
      .count()
  );

  uln_fifo #(
      .WIDTH($bits(pending_t)),
      .DEPTH(PENDING_DEPTH)
  ) u_pending (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(pending_push),
      .push_ready(pending_push_ready),
      .push_data({tok_slot, tok_params}),
      .pop_valid(pending_valid),
      .pop_ready(fill.done_valid),
      .pop_data(pending_head),
      .count()
  );

  // token resolution
  logic cmd_valid;
  logic tok_killed;
  logic tok_live;
  logic tok_take;

  assign tok_killed = kill[tok_slot];
  assign tok_live = tok_valid && (tok_kind == TOK_BLOCK) && !tok_killed;
  assign tok_take = tok_valid && order_push_ready &&
      (!tok_live || (!cmd_valid && bank_found && pending_push_ready));
  assign order_push = tok_take;
  assign pending_push = tok_take && tok_live;

  always_comb begin
    order_in = '0;
    order_in.job_end = (tok_kind == TOK_JOB_END);
    order_in.slot = tok_slot;
    order_in.core = pick_core;
    order_in.dropped = !tok_live;
    order_in.params = tok_params;
    order_in.end_status = tok_end_status;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tok_valid <= 1'b0;
    end else if (blk.valid && blk.ready) begin
      tok_valid <= 1'b1;
    end else if (tok_take) begin
      tok_valid <= 1'b0;
    end
  end

  // fill command
  logic [SLOT_W-1:0] cmd_slot;
  logic [CORE_ID_W-1:0] cmd_core;
  logic cmd_bank;
  uln_blk_params_t cmd_params;
  logic [AXI_ADDR_W-1:0] cmd_llr_addr;
  logic [AXI_ADDR_W-1:0] cmd_csi_addr;
  logic cmd_csi_en;
  logic [SCALE_W-1:0] cmd_scale;

  assign fill.cmd_valid = cmd_valid;
  assign fill.cmd_slot = cmd_slot;
  assign fill.cmd_core = cmd_core[0];
  assign fill.cmd_bank = cmd_bank;
  assign fill.cmd_params = cmd_params;
  assign fill.cmd_llr_addr = cmd_llr_addr;
  assign fill.cmd_csi_addr = cmd_csi_addr;
  assign fill.cmd_csi_en = cmd_csi_en;
  assign fill.cmd_scale = cmd_scale;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid <= 1'b0;
      turn <= '0;
    end else begin
      if (fill.cmd_ready) begin
        cmd_valid <= 1'b0;
      end
      if (pending_push) begin
        cmd_valid <= 1'b1;
        turn <= (int'(pick_core) + 1 >= NUM_CORES) ? '0 : pick_core + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pending_push) begin
      cmd_slot <= tok_slot;
      cmd_core <= pick_core;
      cmd_bank <= pick_bank;
      cmd_params <= tok_params;
      cmd_llr_addr <= slot_job[tok_slot].desc.in_addr[AXI_ADDR_W-1:0] + AXI_ADDR_W'(tok_llr_offset);
      cmd_csi_addr <= slot_job[tok_slot].desc.csi_addr[AXI_ADDR_W-1:0] +
          AXI_ADDR_W'(tok_csi_offset);
      cmd_csi_en <= slot_job[tok_slot].desc.csi_en;
      cmd_scale <= slot_job[tok_slot].desc.scale;
    end
  end

  // per core, loaded banks waiting for a start and the fate of each block in core order
  logic [DEC_CORES-1:0] start_valid;
  loaded_t start_entry[DEC_CORES];
  logic [DEC_CORES-1:0] loaded_valid;
  loaded_t loaded_head[DEC_CORES];
  logic [DEC_CORES-1:0] loaded_drop;
  logic [DEC_CORES-1:0] loaded_start;
  logic [DEC_CORES-1:0] decision_room;
  logic [DEC_CORES-1:0] decision_valid;
  logic [DEC_CORES-1:0] decision_head;
  // entries past NUM_CORES have no queue behind them
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DEC_CORES-1:0] decision_push;
  logic [DEC_CORES-1:0] decision_in;
  logic [DEC_CORES-1:0] decision_pop;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DEC_CORES-1:0] claimed;

  for (genvar k = 0; k < DEC_CORES; k++) begin : g_lane
    if (k < NUM_CORES) begin : g_used
      logic loaded_push;

      assign loaded_push = fill.done_valid && (fill.done_core == 1'(k));

      uln_fifo #(
          .WIDTH($bits(loaded_t)),
          .DEPTH(2)
      ) u_loaded (
          .clk(clk),
          .rst_n(rst_n),
          .push_valid(loaded_push),
          .push_ready(),
          .push_data({
            fill.done_bank,
            pending_head.slot,
            pending_head.params,
            fill.done_top_col,
            fill.done_written
          }),
          .pop_valid(loaded_valid[k]),
          .pop_ready(loaded_drop[k] || loaded_start[k]),
          .pop_data(loaded_head[k]),
          .count()
      );

      uln_fifo #(
          .WIDTH(1),
          .DEPTH(DECISION_DEPTH)
      ) u_decision (
          .clk(clk),
          .rst_n(rst_n),
          .push_valid(decision_push[k]),
          .push_ready(decision_room[k]),
          .push_data(decision_in[k]),
          .pop_valid(decision_valid[k]),
          .pop_ready(decision_pop[k]),
          .pop_data(decision_head[k]),
          .count()
      );

      assign core_start_ready[k] = core[k].start_ready;
      assign core_release[k] = core[k].bank_release;
      assign core_release_id[k] = core[k].bank_release_id;
      assign core_res_valid[k] = core[k].res_valid;
      assign core_res_slot[k] = core[k].res_slot;
      assign core_res_block[k] = core[k].res_block;
      assign core_res_status[k] = core[k].res_status;
      assign core_res_data[k] = core[k].res_rd_data;

      assign core[k].start_valid = start_valid[k];
      assign core[k].start_bank = start_entry[k].bank;
      assign core[k].start_slot = start_entry[k].slot;
      assign core[k].start_params = start_entry[k].params;
      assign core[k].start_top_col = start_entry[k].top_col;
      assign core[k].start_written = start_entry[k].written;
      assign core[k].res_rd_en = cb.rd_en && (cb.rd_core == CORE_ID_W'(k));
      assign core[k].res_rd_col = cb.rd_col;
      assign core[k].res_done = cb.res_done && (cb.res_core == CORE_ID_W'(k));
    end else begin : g_absent
      assign loaded_valid[k] = 1'b0;
      assign loaded_head[k] = '0;
      assign decision_room[k] = 1'b0;
      assign decision_valid[k] = 1'b0;
      assign decision_head[k] = 1'b0;
      assign core_start_ready[k] = 1'b0;
      assign core_release[k] = 1'b0;
      assign core_release_id[k] = 1'b0;
      assign core_res_valid[k] = 1'b0;
      assign core_res_slot[k] = '0;
      assign core_res_block[k] = '0;
      assign core_res_status[k] = '0;
      assign core_res_data[k] = '0;
    end

    // a killed block is released here undecoded, a started one runs to its result
    assign loaded_drop[k] = loaded_valid[k] && !start_valid[k] && decision_room[k] &&
        kill[loaded_head[k].slot];
    assign loaded_start[k] = loaded_valid[k] && !start_valid[k] && decision_room[k] &&
        !kill[loaded_head[k].slot];
    assign decision_push[k] = loaded_drop[k] || (start_valid[k] && core_start_ready[k]);
    assign decision_in[k] = loaded_drop[k];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        start_valid[k] <= 1'b0;
      end else if (loaded_start[k]) begin
        start_valid[k] <= 1'b1;
      end else if (core_start_ready[k]) begin
        start_valid[k] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (loaded_start[k]) begin
        start_entry[k] <= loaded_head[k];
      end
    end
  end

  // bank states
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < int'(DEC_CORES); c++) begin
        bank_state[c][0] <= BANK_FREE;
        bank_state[c][1] <= BANK_FREE;
      end
    end else begin
      if (pending_push) begin
        bank_state[pick_core][pick_bank] <= BANK_FILLING;
      end
      if (fill.done_valid) begin
        bank_state[fill.done_core][fill.done_bank] <= BANK_FULL;
      end
      for (int c = 0; c < int'(DEC_CORES); c++) begin
        if (loaded_drop[c]) begin
          bank_state[c][loaded_head[c].bank] <= BANK_FREE;
        end
        if (start_valid[c] && core_start_ready[c]) begin
          bank_state[c][start_entry[c].bank] <= BANK_DECODING;
        end
        if (core_release[c]) begin
          bank_state[c][core_release_id[c]] <= BANK_FREE;
        end
      end
    end
  end

  // results to the concatenator in code-block order
  logic item_push;
  logic item_push_ready;
  item_t item_in;
  item_t item_out;
  logic head_ready;
  logic [CORE_ID_W-1:0] head_core;

  assign head_core = order_head.core;

  always_comb begin
    item_in = '0;
    item_in.job_end = order_head.job_end;
    item_in.slot = order_head.slot;
    item_in.core = head_core;
    item_in.params = order_head.params;
    item_in.end_status = order_head.end_status;
    head_ready = 1'b0;
    if (order_head.job_end) begin
      head_ready = 1'b1;
    end else if (order_head.dropped) begin
      head_ready = 1'b1;
      item_in.status.dropped = 1'b1;
    end else if (decision_valid[head_core] && decision_head[head_core]) begin
      head_ready = 1'b1;
      item_in.status.dropped = 1'b1;
    end else if (decision_valid[head_core]) begin
      head_ready = core_res_valid[head_core] && !claimed[head_core] &&
          (core_res_slot[head_core] == order_head.slot) &&
          (core_res_block[head_core] == order_head.params.block);
      item_in.held = 1'b1;
      item_in.status = core_res_status[head_core];
    end
  end

  assign item_push = order_valid && head_ready && item_push_ready;
  assign order_pop = item_push;

  always_comb begin
    decision_pop = '0;
    if (item_push && !order_head.job_end && !order_head.dropped) begin
      decision_pop[head_core] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      claimed <= '0;
    end else begin
      for (int c = 0; c < int'(DEC_CORES); c++) begin
        if (cb.res_done && (cb.res_core == CORE_ID_W'(c))) begin
          claimed[c] <= 1'b0;
        end
      end
      if (item_push && item_in.held) begin
        claimed[head_core] <= 1'b1;
      end
    end
  end

  uln_skid #(
      .WIDTH($bits(item_t))
  ) u_item (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(item_push),
      .in_ready(item_push_ready),
      .in_data(item_in),
      .out_valid(cb.item_valid),
      .out_ready(cb.item_ready),
      .out_data(item_out)
  );

  assign cb.item_end = item_out.job_end;
  assign cb.item_slot = item_out.slot;
  assign cb.item_core = item_out.core;
  assign cb.item_held = item_out.held;
  assign cb.item_status = item_out.status;
  assign cb.item_params = item_out.params;
  assign cb.item_end_status = item_out.end_status;

  // result buffer read data follows the core read last
  logic [CORE_ID_W-1:0] read_core;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_core <= '0;
    end else if (cb.rd_en) begin
      read_core <= cb.rd_core;
    end
  end

  assign cb.rd_data = core_res_data[read_core];

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
