module uln_dec_core
  import uln_pkg::*;
  import uln_core_pkg::*;
#(
    parameter int unsigned LANES = 384,
    parameter bit RETRY_EN = 1
) (
    input logic clk,
    input logic rst_n,
    input logic core_id,
    uln_chan_fill_if.mem fill,
    uln_chan_fill_if.mem comb,
    uln_core_if.core ctl,
    input logic [MAX_JOB_SLOTS-1:0] kill
);

  localparam int unsigned QUIET_CYCLES = 6;
  localparam int unsigned QUIET_W = 3;
  localparam int unsigned CM_WORD_W = LANES * (CM_W - 1);
  localparam int unsigned Q_WORD_W = LANES * (Q_W + 1);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_SETUP,
    ST_LAUNCH,
    ST_DECODE,
    ST_QUIET,
    ST_UNLOAD_WAIT,
    ST_UNLOAD,
    ST_VERDICT,
    ST_DROP_WAIT
  } state_e;

  state_e state;
  // the block parameters carry fields for other units
  /* verilator lint_off UNUSEDSIGNAL */
  uln_blk_params_t params;
  /* verilator lint_on UNUSEDSIGNAL */
  logic bank;
  logic [SLOT_W-1:0] slot;
  logic [COL_W-1:0] top_col;
  logic [MAX_COLS-1:0] written;
  logic retry_attempt;
  logic killed;
  logic released;
  logic [QUIET_W-1:0] quiet;
  logic [LAYER_W-1:0] last_layer;
  logic [LAYER_W:0] target;
  logic [LANES-1:0] lane_mask;
  logic [1:0] poly_sel;
  logic [OFFSET_W-1:0] offset;
  logic attempt_start;
  logic flush;
  logic final_attempt;
  logic later_sweep_seen;
  logic release_now;
  logic retry_wanted;
  logic kill_end;
  logic [ITER_W:0] layers_started;
  logic [ITER_W:0] layers_done;

  // datapath connections
  logic sched_valid;
  read_entry_t sched_entry;
  logic sched_ready;
  logic chan_rd_en;
  logic chan_rd_take;
  logic [COL_W-1:0] chan_rd_col;
  logic chan_rd_written;
  logic [fill_width(LANES)-1:0] chan_rd_lo;
  logic [fill_width(LANES)-1:0] chan_rd_hi;
  logic [LANES-1:0][SOFT_W-1:0] chan_rd_data;
  logic issue_app_rd_en;
  logic [COL_W-1:0] issue_app_rd_col;
  logic [LANES-1:0][APP_W-1:0] app_rd_data;
  logic sign_rd_en;
  logic [EDGE_W-1:0] sign_rd_edge;
  logic [LANES-1:0] sign_rd_data;
  logic cm_rd_en;
  logic [LAYER_W-1:0] cm_rd_layer;
  logic [LANES-1:0][CM_W-2:0] cm_rd_data;
  logic info_wr_en;
  logic [READ_INDEX_W-1:0] info_wr_index;
  edge_info_t info_wr_data;
  logic info_rd_en;
  logic [READ_INDEX_W-1:0] info_rd_index;
  edge_info_t info_rd_data;
  logic slot_free_valid;
  logic [Q_SLOT_W-1:0] slot_free;
  logic credit_return;
  logic rec_valid;
  layer_rec_t rec;
  logic issue_shift_valid;
  logic [LANES-1:0][APP_W-1:0] issue_shift_data;
  logic [ZC_W-1:0] issue_shift_amount;
  shift_tag_t issue_shift_tag;
  logic [LANES-1:0][CH_LLR_W-1:0] r_old;
  // observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic fired;
  logic fired_first;
  logic fired_later_sweep;
  logic issue_open;
  logic [MAX_COLS-1:0] pending;
  /* verilator lint_on UNUSEDSIGNAL */
  logic q_rd_en;
  logic [Q_SLOT_W-1:0] q_rd_slot;
  logic [LANES-1:0][Q_W:0] q_rd_data;
  logic upd_valid;
  // the unload keeps only the low bits of the shift
  /* verilator lint_off UNUSEDSIGNAL */
  upd_tag_t upd_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LANES-1:0][APP_W-1:0] upd_app;
  logic [LANES-1:0] upd_r_sign;
  logic [LANES-1:0] upd_hd;
  logic [LANES-1:0] upd_old_hd;
  logic upd_early_valid;
  // only the column and edge of the next write are taken early
  /* verilator lint_off UNUSEDSIGNAL */
  upd_tag_t upd_early_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic wr_early;
  logic [shift_width(LANES)-1:0] upd_rotation;
  logic wr_en;
  logic stop;
  logic stop_next;
  logic attempt_end;
  logic syndrome_ok;
  logic [ITER_W-1:0] iterations;
  logic unload_start;
  logic unload_app_rd_en;
  logic [COL_W-1:0] unload_app_rd_col;
  logic unload_shift_valid;
  logic [LANES-1:0][APP_W-1:0] unload_shift_data;
  logic [ZC_W-1:0] unload_shift_amount;
  logic back_valid;
  logic crc_valid;
  logic [LANES-1:0] crc_bits;
  logic unload_done;
  logic crc_ready;
  logic crc_zero;
  logic shift_in_valid;
  logic [LANES-1:0][APP_W-1:0] shift_in_data;
  logic [ZC_W-1:0] shift_in_amount;
  shift_tag_t shift_in_tag;
  logic shift_out_valid;
  logic [LANES-1:0][APP_W-1:0] shift_out_data;
  shift_tag_t shift_out_tag;
  logic min_in_valid;
  min_tag_t min_in_tag;
  logic q_valid;
  logic [LANES-1:0][Q_W-1:0] q_data;
  logic [LANES-1:0] q_hd;
  // the q word needs only its slot, the result only its layer
  /* verilator lint_off UNUSEDSIGNAL */
  min_tag_t q_tag;
  logic res_valid;
  logic [LANES-1:0][CM_MAG_W-1:0] res_min1;
  logic [LANES-1:0][CM_MAG_W-1:0] res_min2;
  logic [LANES-1:0][RANK_W-1:0] res_idx;
  logic [LANES-1:0] res_parity;
  min_tag_t res_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LANES-1:0][Q_W:0] q_word;
  logic [LANES-1:0][CM_W-2:0] cm_word;

  // block control
  assign ctl.start_ready = (state == ST_IDLE);
  assign final_attempt = !(RETRY_EN && params.retry_en) || retry_attempt;
  assign retry_wanted = RETRY_EN && params.retry_en && !retry_attempt && !crc_zero;
  assign kill_end = killed && (layers_started == layers_done) && !attempt_end;
  assign attempt_start = (state == ST_LAUNCH);
  assign flush = (state == ST_QUIET) && (quiet == '0) && !issue_open;
  assign unload_start = (state == ST_UNLOAD_WAIT) && !ctl.res_valid && crc_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      retry_attempt <= 1'b0;
      killed <= 1'b0;
      quiet <= '0;
    end else begin
      if (state != ST_IDLE && kill[slot]) begin
        killed <= 1'b1;
      end
      case (state)
        ST_IDLE: begin
          if (ctl.start_valid) begin
            retry_attempt <= 1'b0;
            killed <= kill[ctl.start_slot];
            state <= kill[ctl.start_slot] ? ST_DROP_WAIT : ST_SETUP;
          end
        end
        ST_SETUP: begin
          state <= ST_LAUNCH;
        end
        ST_LAUNCH: begin
          state <= ST_DECODE;
        end
        ST_DECODE: begin
          if (attempt_end || kill_end) begin
            quiet <= QUIET_W'(QUIET_CYCLES - 1);
            state <= ST_QUIET;
          end
        end
        ST_QUIET: begin
          quiet <= issue_open ? QUIET_W'(QUIET_CYCLES - 1) : quiet - 1'b1;
          if (quiet == '0) begin
            state <= killed ? ST_DROP_WAIT : ST_UNLOAD_WAIT;
          end
        end
        ST_UNLOAD_WAIT: begin
          if (unload_start) begin
            state <= ST_UNLOAD;
          end
        end
        ST_UNLOAD: begin
          if (unload_done) begin
            state <= ST_VERDICT;
          end
        end
        ST_VERDICT: begin
          if (killed) begin
            state <= ST_DROP_WAIT;
          end else if (retry_wanted) begin
            retry_attempt <= 1'b1;
            state <= ST_SETUP;
          end else begin
            state <= ST_IDLE;
          end
        end
        default: begin
          if (!ctl.res_valid) begin
            state <= ST_IDLE;
          end
        end
      endcase
    end
  end

  // block parameters
  always_ff @(posedge clk) begin
    if (state == ST_IDLE && ctl.start_valid) begin
      params <= ctl.start_params;
      bank <= ctl.start_bank;
      slot <= ctl.start_slot;
      top_col <= ctl.start_top_col;
      written <= ctl.start_written;
    end
  end

  // active layers, termination target, lanes in use and crc polynomial
  always_ff @(posedge clk) begin
    if (state == ST_SETUP) begin
      logic [COL_W:0] above_info;
      above_info = {1'b0, top_col} - (params.bg2 ? (COL_W + 1)'(BG2_INFO_COLS)
                                                  : (COL_W + 1)'(BG1_INFO_COLS));
      if (above_info[COL_W] || above_info < (COL_W + 1)'(CORE_LAYERS)) begin
        last_layer <= LAYER_W'(CORE_LAYERS - 1);
      end else if (above_info >= (COL_W + 1)'(params.bg2 ? BG2_ROWS : BG1_ROWS)) begin
        last_layer <= LAYER_W'((params.bg2 ? BG2_ROWS : BG1_ROWS) - 1);
      end else begin
        last_layer <= LAYER_W'(above_info);
      end
      for (int lane = 0; lane < LANES; lane++) begin
        lane_mask[lane] <= (ZC_W'(lane) < params.zc);
      end
      offset <= retry_attempt ? params.retry_offset : params.offset;
    end
    if (state == ST_LAUNCH) begin
      target <= {1'b0, last_layer} + 1'b1;
    end
  end

  assign poly_sel = !params.tb_crc_in_block ? 2'd1 : (params.tb_crc24 ? 2'd0 : 2'd2);

  // layers begun and finished, for a kill at a layer boundary
  always_ff @(posedge clk) begin
    if (!rst_n || attempt_start) begin
      layers_started <= '0;
      layers_done <= '0;
    end else begin
      if (fired_first) begin
        layers_started <= layers_started + 1'b1;
      end
      if (wr_en && upd_tag.last) begin
        layers_done <= layers_done + 1'b1;
      end
    end
  end

  // bank release once the last attempt has read the bank for the last time
  always_ff @(posedge clk) begin
    if (!rst_n || attempt_start) begin
      later_sweep_seen <= 1'b0;
    end else if (fired_later_sweep) begin
      later_sweep_seen <= 1'b1;
    end
  end

  always_comb begin
    release_now = 1'b0;
    case (state)
      ST_IDLE: release_now = ctl.start_valid && kill[ctl.start_slot];
      ST_DECODE: release_now = final_attempt && later_sweep_seen;
      ST_QUIET: release_now = flush && (final_attempt || killed);
      ST_VERDICT: release_now = !retry_wanted || killed;
      default: release_now = 1'b0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      released <= 1'b0;
      ctl.bank_release <= 1'b0;
    end else begin
      ctl.bank_release <= release_now && (state == ST_IDLE || !released);
      if (state == ST_IDLE) begin
        released <= release_now;
      end else if (release_now) begin
        released <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (release_now && (state == ST_IDLE || !released)) begin
      ctl.bank_release_id <= (state == ST_IDLE) ? ctl.start_bank : bank;
    end
  end

  // result handed over
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctl.res_valid <= 1'b0;
    end else if (ctl.res_valid && ctl.res_done) begin
      ctl.res_valid <= 1'b0;
    end else if ((state == ST_VERDICT && !retry_wanted && !killed)
                 || (state == ST_DROP_WAIT && !ctl.res_valid)) begin
      ctl.res_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_VERDICT && !retry_wanted && !killed) begin
      ctl.res_slot <= slot;
      ctl.res_block <= params.block;
      ctl.res_status <= '{
          dropped: 1'b0,
          retried: retry_attempt,
          crc_ok: crc_zero,
          syndrome_ok: syndrome_ok,
          iterations: iterations
      };
    end else if (state == ST_DROP_WAIT && !ctl.res_valid) begin
      ctl.res_slot   <= slot;
      ctl.res_block  <= params.block;
      ctl.res_status <= '{dropped: 1'b1, default: '0};
    end
  end

  // channel banks
  uln_chan_mem #(
      .LANES(LANES),
      .CHAN_LATENCY(2)
  ) u_chan_mem (
      .clk(clk),
      .rst_n(rst_n),
      .core_id(core_id),
      .fill(fill),
      .comb(comb),
      .rd_en(chan_rd_en),
      .rd_take(chan_rd_take),
      .rd_bank(bank),
      .rd_col(chan_rd_col),
      .rd_written(chan_rd_written),
      .rd_lo(chan_rd_lo),
      .rd_hi(chan_rd_hi),
      .rd_data(chan_rd_data)
  );

  // read sequence
  uln_layer_sched #(
      .LANES(LANES)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .start(attempt_start),
      .flush(flush),
      .bg2(params.bg2),
      .set_idx(params.set_idx),
      .zc(params.zc),
      .zc_a(params.zc_a),
      .zc_j(params.zc_j),
      .k_prime(params.k_prime),
      .k(params.k),
      .last_layer(last_layer),
      .max_iter(params.max_iter),
      .written(written),
      .out_valid(sched_valid),
      .out_entry(sched_entry),
      .out_ready(sched_ready)
  );

  // The issue sees the update before the stop gates it, which keeps the stop off the path to the
  // read enables. Once the stop is set the issue fires nothing, and the flush clears what the
  // blocked writes did to its scoreboard.
  uln_core_issue #(
      .LANES(LANES)
  ) u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .halt(state != ST_DECODE),
      .halt_at_layer(killed),
      .squash(stop),
      .in_valid(sched_valid),
      .in_entry(sched_entry),
      .in_ready(sched_ready),
      .chan_rd_en(chan_rd_en),
      .chan_rd_take(chan_rd_take),
      .chan_rd_col(chan_rd_col),
      .chan_rd_written(chan_rd_written),
      .chan_rd_lo(chan_rd_lo),
      .chan_rd_hi(chan_rd_hi),
      .chan_rd_data(chan_rd_data),
      .app_rd_en(issue_app_rd_en),
      .app_rd_col(issue_app_rd_col),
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
      .wr_valid(upd_valid),
      .wr_col(upd_tag.col),
      .wr_edge(upd_tag.edge_id),
      .wr_app(upd_app),
      .wr_sign(upd_r_sign),
      .slot_free_valid(slot_free_valid),
      .slot_free(slot_free),
      .credit_return(credit_return),
      .rec_valid(rec_valid),
      .rec(rec),
      .shift_valid(issue_shift_valid),
      .shift_data(issue_shift_data),
      .shift_amount(issue_shift_amount),
      .shift_tag(issue_shift_tag),
      .r_old(r_old),
      .fired(fired),
      .fired_first(fired_first),
      .fired_later_sweep(fired_later_sweep),
      .layer_open(issue_open),
      .pending(pending)
  );

  // app memory, stored rotated by the shift of the layer that wrote each column last
  uln_ram_1r1w #(
      .WIDTH (LANES * APP_W),
      .DEPTH (MAX_COLS),
      .WR_REG(1'b1)
  ) u_app_ram (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(issue_app_rd_en || unload_app_rd_en),
      .rd_addr(unload_app_rd_en ? unload_app_rd_col : issue_app_rd_col),
      .rd_data(app_rd_data),
      .wr_en(wr_early),
      .wr_addr(upd_early_tag.col),
      .wr_data(upd_app)
  );

  // check messages: signs per edge, minima per layer
  uln_ram_1r1w #(
      .WIDTH (LANES),
      .DEPTH (MAX_EDGES),
      .WR_REG(1'b1)
  ) u_sign_ram (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(sign_rd_en),
      .rd_addr(sign_rd_edge),
      .rd_data(sign_rd_data),
      .wr_en(wr_early),
      .wr_addr(upd_early_tag.edge_id),
      .wr_data(upd_r_sign)
  );

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      cm_word[lane] = {res_min1[lane], res_min2[lane], res_idx[lane]};
    end
  end

  uln_ram_1r1w #(
      .WIDTH(CM_WORD_W),
      .DEPTH(MAX_ROWS)
  ) u_cm_ram (
      .clk(clk),
      .rd_en(cm_rd_en),
      .rd_addr(cm_rd_layer),
      .rd_data(cm_rd_data),
      .wr_en(res_valid),
      .wr_addr(res_tag.layer),
      .wr_data(cm_word)
  );

  // edge information for the drain, addressed by write position
  uln_ram_1r1w #(
      .WIDTH($bits(edge_info_t)),
      .DEPTH(MAX_EDGES)
  ) u_info_ram (
      .clk(clk),
      .rd_en(info_rd_en),
      .rd_addr(info_rd_index),
      .rd_data(info_rd_data),
      .wr_en(info_wr_en),
      .wr_addr(info_wr_index),
      .wr_data(info_wr_data)
  );

  // shifter, shared with the unload
  assign shift_in_valid = (state == ST_UNLOAD) ? unload_shift_valid : issue_shift_valid;
  assign shift_in_data = (state == ST_UNLOAD) ? unload_shift_data : issue_shift_data;
  assign shift_in_amount = (state == ST_UNLOAD) ? unload_shift_amount : issue_shift_amount;
  assign shift_in_tag = (state == ST_UNLOAD) ? '{unload: 1'b1, default: '0} : issue_shift_tag;

  uln_qc_shifter #(
      .LANES (LANES),
      .WIDTH (APP_W),
      .TAG_W ($bits(shift_tag_t)),
      .STAGES(SHIFTER_STAGES)
  ) u_shifter (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(shift_in_valid),
      .in_data(shift_in_data),
      .in_shift(shift_in_amount),
      .in_zc(params.zc),
      .in_tag(shift_in_tag),
      .out_valid(shift_out_valid),
      .out_data(shift_out_data),
      .out_tag(shift_out_tag)
  );

  assign min_in_valid = shift_out_valid && !shift_out_tag.unload;
  assign min_in_tag   = '{slot: shift_out_tag.slot, layer: shift_out_tag.layer};
  assign back_valid   = shift_out_valid && shift_out_tag.unload;

  // minimum search, the rank of each q word is not needed because the slot says where it goes
  /* verilator lint_off PINCONNECTEMPTY */
  uln_cnu_min #(
      .LANES(LANES),
      .TAG_W($bits(min_tag_t)),
      .MIN_LATENCY(2),
      .RES_LATENCY(2)
  ) u_min (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(min_in_valid),
      .in_first(shift_out_tag.first),
      .in_last(shift_out_tag.last),
      .in_edge(shift_out_tag.rank),
      .in_app(shift_out_data),
      .in_r_old(r_old),
      .in_offset(offset),
      .in_tag(min_in_tag),
      .q_valid(q_valid),
      .q_data(q_data),
      .q_hd(q_hd),
      .q_edge(),
      .q_tag(q_tag),
      .res_valid(res_valid),
      .res_min1(res_min1),
      .res_min2(res_min2),
      .res_idx(res_idx),
      .res_parity(res_parity),
      .res_tag(res_tag)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // q buffer with the hard decision as read
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      q_word[lane] = {q_hd[lane], q_data[lane]};
    end
  end

  uln_ram_1r1w #(
      .WIDTH(Q_WORD_W),
      .DEPTH(Q_SLOTS)
  ) u_q_ram (
      .clk(clk),
      .rd_en(q_rd_en),
      .rd_addr(q_rd_slot),
      .rd_data(q_rd_data),
      .wr_en(q_valid),
      .wr_addr(q_tag.slot),
      .wr_data(q_word)
  );

  // drain in layer order
  uln_core_drain #(
      .LANES(LANES)
  ) u_drain (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .halt(stop),
      .bg2(params.bg2),
      .rec_valid(rec_valid),
      .rec(rec),
      .res_valid(res_valid),
      .res_min1(res_min1),
      .res_min2(res_min2),
      .res_idx(res_idx),
      .res_parity(res_parity),
      .info_rd_en(info_rd_en),
      .info_rd_index(info_rd_index),
      .info_rd_data(info_rd_data),
      .q_rd_en(q_rd_en),
      .q_rd_slot(q_rd_slot),
      .q_rd_data(q_rd_data),
      .slot_free_valid(slot_free_valid),
      .slot_free(slot_free),
      .credit_return(credit_return),
      .early_valid(upd_early_valid),
      .early_tag(upd_early_tag),
      .out_valid(upd_valid),
      .out_tag(upd_tag),
      .out_app(upd_app),
      .out_r_sign(upd_r_sign),
      .out_hd(upd_hd),
      .out_old_hd(upd_old_hd)
  );

  // no write once the block has stopped
  // The app and sign memories take the write enable a cycle ahead from the stop's next value, and
  // wr_en is the same decision registered, which keeps the stop off the macro enable pins.
  assign wr_early = upd_early_valid && !stop_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_en <= 1'b0;
    end else begin
      wr_en <= wr_early;
    end
  end

  uln_term #(
      .LANES(LANES)
  ) u_term (
      .clk(clk),
      .rst_n(rst_n),
      .start(attempt_start),
      .early_term_en(params.early_term_en),
      .target(target),
      .lane_mask(lane_mask),
      .wr_valid(wr_en),
      .wr_tag(upd_tag),
      .wr_hd(upd_hd),
      .wr_old_hd(upd_old_hd),
      .stop(stop),
      .stop_next(stop_next),
      .attempt_end(attempt_end),
      .syndrome_ok(syndrome_ok),
      .iterations(iterations)
  );

  // hard decisions out through the shifter, and the crc
  // the stored shift is below the largest Zc this lane count runs
  assign upd_rotation = upd_tag.shift[shift_width(LANES)-1:0];

  uln_core_unload #(
      .LANES(LANES)
  ) u_unload (
      .clk(clk),
      .rst_n(rst_n),
      .start(unload_start),
      .zc(params.zc),
      .k_prime(params.k_prime),
      .lane_mask(lane_mask),
      .rot_wr_en(wr_en),
      .rot_wr_col(upd_tag.col),
      .rot_wr_shift(upd_rotation),
      .app_rd_en(unload_app_rd_en),
      .app_rd_col(unload_app_rd_col),
      .app_rd_data(app_rd_data),
      .shift_valid(unload_shift_valid),
      .shift_data(unload_shift_data),
      .shift_amount(unload_shift_amount),
      .back_valid(back_valid),
      .back_data(shift_out_data),
      .crc_valid(crc_valid),
      .crc_bits(crc_bits),
      .done(unload_done),
      .res_rd_en(ctl.res_rd_en),
      .res_rd_col(ctl.res_rd_col),
      .res_rd_data(ctl.res_rd_data)
  );

  uln_core_crc #(
      .LANES(LANES)
  ) u_crc (
      .clk(clk),
      .rst_n(rst_n),
      .setup(state == ST_LAUNCH && !retry_attempt),
      .poly_sel(poly_sel),
      .zc_a(params.zc_a),
      .zc_j(params.zc_j),
      .ready(crc_ready),
      .clear(unload_start),
      .col_valid(crc_valid),
      .col_bits(crc_bits),
      .zero(crc_zero)
  );

endmodule
