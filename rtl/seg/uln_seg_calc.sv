module uln_seg_calc
  import uln_pkg::*;
#(
    parameter int unsigned LANES = 384,
    parameter bit ENCODER_EN = 1'b1,
    parameter bit HARQ_EN = 1'b1,
    parameter bit RETRY_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,
    uln_job_if.sink job,
    input logic [OFFSET_W-1:0] offset_bg1,
    input logic [OFFSET_W-1:0] retry_offset_bg1,
    input logic [OFFSET_W-1:0] offset_bg2,
    input logic [OFFSET_W-1:0] retry_offset_bg2,
    input logic [31:0] harq_stride,
    input logic [HARQ_FMT_W-1:0] harq_format,
    input logic [MAX_JOB_SLOTS-1:0] kill,
    uln_blk_if.source blk
);

  localparam int unsigned DIV_W = 32;
  localparam int unsigned MUL_B_W = 8;
  localparam int unsigned CB_CRC_BITS = 24;
  localparam int unsigned TB_CRC24_MIN = 3825;
  localparam int unsigned TBS_MAX_BG1 = MAX_BLOCKS * (KCB_BG1 - CB_CRC_BITS) - 24;
  localparam int unsigned TBS_MAX_BG2 = MAX_BLOCKS * (KCB_BG2 - CB_CRC_BITS) - 24;

  typedef enum logic [5:0] {
    IDLE,
    CHECK,
    SIZE,
    SEGMENT,
    DIV_BLOCKS,
    BLOCKS_KNOWN,
    MUL_CRC,
    ADD_CRC,
    DIV_KPRIME,
    ZC_COMPARE,
    ZC_PICK,
    ZC_LOAD,
    MUL_K,
    MUL_N,
    LBRM_SUM,
    DIV_NCB,
    NCB_MIN,
    NCB_SPAN,
    NCB_CHECK,
    DIV_COLUMNS,
    MUL_COLUMNS,
    ROUND_BYTES,
    MUL_STRIDE,
    STRIDE_CHECK,
    MUL_K0,
    DIV_K0,
    MUL_K0_ZC,
    DIV_SYMBOLS,
    DIV_E,
    MUL_SYMBOLS,
    MUL_E,
    E_SUM,
    E_CHECK,
    EMIT,
    JOB_END
  } state_e;

  state_e state;

  // job fields
  logic [SLOT_W-1:0] slot;
  logic [3:0] opcode;
  logic bg2;
  logic [1:0] rv;
  logic [3:0] qm;
  logic [2:0] layers;
  logic [5:0] qm_layers;
  logic early_term_en;
  logic retry_en;
  logic harq_en;
  logic lbrm_en;
  logic [31:0] tbs;
  logic [31:0] g;
  logic [31:0] tbs_lbrm;
  logic [ITER_W-1:0] max_iter;
  logic [OFFSET_W-1:0] offset;
  logic [OFFSET_W-1:0] retry_offset;

  // derived values
  logic [7:0] status;
  logic field_error;
  logic blocks_known;
  logic [TBS_W-1:0] b_size;
  logic multi_block;
  logic [2:0] kb_sel;
  logic [BLOCK_W-1:0] blocks;
  logic [TBS_W-1:0] b_prime;
  logic [K_W-1:0] k_prime;
  logic [ZC_W-1:0] zc;
  logic [SET_W-1:0] set_idx;
  logic [3:0] zc_a;
  logic [2:0] zc_j;
  logic [K_W-1:0] k;
  logic [N_W-1:0] n;
  logic [DIV_W-1:0] lbrm_limit;
  logic [N_W-1:0] ncb;
  logic [DIV_W-1:0] ncb_quotient;
  logic [N_W:0] ncb_end;
  logic [HARQ_FMT_W-1:0] job_format;
  logic [MUL_B_W-1:0] full_columns;
  logic [ZC_W-1:0] last_lanes;
  logic [ZC_W-1:0] zc_bytes;
  logic [ZC_W-1:0] last_bytes;
  logic [N_W-1:0] harq_data_bytes;
  logic [31:0] harq_block_bytes;
  logic [31:0] harq_bytes;
  logic [DIV_W-1:0] k0_product;
  logic [7:0] k0_quotient;
  logic [N_W-1:0] k0;
  logic [DIV_W-1:0] symbols;
  logic [DIV_W-1:0] symbols_per_block;
  logic [BLOCK_W-1:0] blocks_up;
  logic [BLOCK_W-1:0] lo_blocks;
  logic [31:0] sym_lo;
  logic [31:0] sym_hi;
  logic [31:0] e_lo;
  logic [31:0] e_hi;

  logic [BLOCK_W-1:0] block;

  assign job.ready = (state == IDLE);

  logic slot_killed;
  logic out_free;
  logic b_over_kcb;

  assign b_over_kcb  = b_size > (bg2 ? TBS_W'(KCB_BG2) : TBS_W'(KCB_BG1));

  assign slot_killed = kill[slot];

  // shared divider
  logic div_start_valid;
  logic div_start_ready;
  logic [DIV_W-1:0] div_dividend;
  logic [DIV_W-1:0] div_divisor;
  logic div_done_valid;
  logic [DIV_W-1:0] div_quotient;
  logic [DIV_W-1:0] div_remainder;
  logic div_started;
  logic div_state;
  logic div_finish;
  logic [K_W-1:0] div_quotient_up;

  assign div_state = (state == DIV_BLOCKS) || (state == DIV_KPRIME) || (state == DIV_NCB) ||
      (state == DIV_COLUMNS) || (state == DIV_K0) || (state == DIV_SYMBOLS) || (state == DIV_E);
  assign div_start_valid = div_state && !div_started;
  assign div_finish = div_state && div_started && div_done_valid;
  assign div_quotient_up = K_W'(div_quotient) + K_W'(div_remainder != '0);

  always_comb begin
    div_dividend = '0;
    div_divisor  = DIV_W'(1);
    unique case (state)
      DIV_BLOCKS: begin
        div_dividend = DIV_W'(b_size);
        div_divisor  = bg2 ? DIV_W'(KCB_BG2 - CB_CRC_BITS) : DIV_W'(KCB_BG1 - CB_CRC_BITS);
      end
      DIV_KPRIME: begin
        div_dividend = DIV_W'(b_prime);
        div_divisor  = DIV_W'(blocks);
      end
      DIV_NCB: begin
        div_dividend = lbrm_limit;
        div_divisor  = DIV_W'({blocks, 1'b0});
      end
      DIV_COLUMNS: begin
        div_dividend = DIV_W'(ncb);
        div_divisor  = DIV_W'(zc);
      end
      DIV_K0: begin
        div_dividend = k0_product;
        div_divisor  = DIV_W'(n);
      end
      DIV_SYMBOLS: begin
        div_dividend = g;
        div_divisor  = DIV_W'(qm_layers);
      end
      DIV_E: begin
        div_dividend = symbols;
        div_divisor  = DIV_W'(blocks);
      end
      default: ;
    endcase
  end

  // the divider result is always taken, so a divide left behind by a kill drains on its own
  uln_divider #(
      .WIDTH(DIV_W)
  ) u_divider (
      .clk(clk),
      .rst_n(rst_n),
      .start_valid(div_start_valid),
      .start_ready(div_start_ready),
      .dividend(div_dividend),
      .divisor(div_divisor),
      .done_valid(div_done_valid),
      .done_ready(1'b1),
      .quotient(div_quotient),
      .remainder(div_remainder)
  );

  // shift-add multiplier
  logic mul_state;
  logic mul_done;
  logic [31:0] mul_acc;
  logic [31:0] mul_a_init;
  logic [MUL_B_W-1:0] mul_b_init;

  assign mul_state = (state == MUL_CRC) || (state == MUL_K) || (state == MUL_N) ||
      (state == MUL_COLUMNS) || (state == MUL_STRIDE) || (state == MUL_K0) || (state == MUL_K0_ZC) ||
      (state == MUL_SYMBOLS) || (state == MUL_E);

  always_comb begin
    mul_a_init = '0;
    mul_b_init = '0;
    unique case (state)
      MUL_CRC: begin
        mul_a_init = 32'(blocks);
        mul_b_init = MUL_B_W'(CB_CRC_BITS);
      end
      MUL_K: begin
        mul_a_init = 32'(zc);
        mul_b_init = bg2 ? MUL_B_W'(BG2_INFO_COLS) : MUL_B_W'(BG1_INFO_COLS);
      end
      MUL_N: begin
        mul_a_init = 32'(zc);
        mul_b_init = bg2 ? MUL_B_W'(BG2_COLS - 2) : MUL_B_W'(BG1_COLS - 2);
      end
      MUL_COLUMNS: begin
        mul_a_init = 32'(zc_bytes);
        mul_b_init = full_columns;
      end
      MUL_STRIDE: begin
        mul_a_init = harq_block_bytes;
        mul_b_init = MUL_B_W'(blocks);
      end
      MUL_K0: begin
        mul_a_init = 32'(ncb);
        mul_b_init = k0_numerator(bg2, rv);
      end
      MUL_K0_ZC: begin
        mul_a_init = 32'(zc);
        mul_b_init = k0_quotient;
      end
      MUL_SYMBOLS: begin
        mul_a_init = symbols_per_block;
        mul_b_init = MUL_B_W'(layers);
      end
      MUL_E: begin
        mul_a_init = sym_lo;
        mul_b_init = MUL_B_W'(qm);
      end
      default: ;
    endcase
  end

  uln_seg_mul #(
      .A_W(32),
      .B_W(MUL_B_W)
  ) u_mul (
      .clk(clk),
      .rst_n(rst_n),
      .active(mul_state),
      .cancel(slot_killed),
      .a_init(mul_a_init),
      .b_init(mul_b_init),
      .done(mul_done),
      .product(mul_acc)
  );

  // starting position numerators per redundancy version
  function automatic logic [MUL_B_W-1:0] k0_numerator(input logic bg2_sel,
                                                      input logic [1:0] version);
    unique case (version)
      2'd1: return bg2_sel ? MUL_B_W'(13) : MUL_B_W'(17);
      2'd2: return bg2_sel ? MUL_B_W'(25) : MUL_B_W'(33);
      2'd3: return bg2_sel ? MUL_B_W'(43) : MUL_B_W'(56);
      default: return '0;
    endcase
  endfunction

  // bytes of a stored column of the given number of positions
  function automatic logic [ZC_W-1:0] column_bytes(input logic [HARQ_FMT_W-1:0] format,
                                                   input logic [ZC_W-1:0] lanes);
    unique case (format)
      HARQ_FMT_6BIT: return lanes - (lanes >> 2);
      HARQ_FMT_4BIT: return (lanes >> 1) + ZC_W'(lanes[0]);
      default: return lanes;
    endcase
  endfunction

  // first checks
  logic opcode_bad;
  logic unsupported;
  logic tbs_bad;
  logic fields_bad;
  logic qm_bad;

  always_comb begin
    opcode_bad = (opcode != OP_DECODE) && (opcode != OP_ENCODE);
    unsupported = ((opcode == OP_ENCODE) && !ENCODER_EN) || (harq_en && !HARQ_EN) ||
        (retry_en && !RETRY_EN);
    tbs_bad = (tbs == '0) || (tbs[2:0] != '0) ||
        (tbs > (bg2 ? 32'(TBS_MAX_BG2) : 32'(TBS_MAX_BG1)));
    qm_bad = !((qm == 4'd1) || (qm == 4'd2) || (qm == 4'd4) || (qm == 4'd6) || (qm == 4'd8));
    fields_bad = qm_bad || (max_iter == '0) || (g == '0) || (lbrm_en && (tbs_lbrm == '0));
  end

  uln_seg_lift u_lift (
      .clk(clk),
      .compare(state == ZC_COMPARE),
      .pick(state == ZC_PICK),
      .load(state == ZC_LOAD),
      .kb_sel(kb_sel),
      .k_prime(k_prime),
      .zc(zc),
      .set_idx(set_idx),
      .zc_a(zc_a),
      .zc_j(zc_j)
  );

  // job sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= IDLE;
      div_started <= 1'b0;
      status <= ST_OK;
      blocks_known <= 1'b0;
    end else begin
      if (div_start_valid && div_start_ready) begin
        div_started <= 1'b1;
      end
      if (div_finish) begin
        div_started <= 1'b0;
      end

      unique case (state)
        IDLE: begin
          if (job.valid) begin
            state <= CHECK;
            status <= ST_OK;
            blocks_known <= 1'b0;
          end
        end

        CHECK: begin
          if (opcode_bad) begin
            status <= ST_DESC_ERROR;
            state  <= JOB_END;
          end else if (unsupported) begin
            status <= ST_UNSUPPORTED;
            state  <= JOB_END;
          end else if (tbs_bad) begin
            status <= ST_DESC_ERROR;
            state  <= JOB_END;
          end else begin
            state <= SIZE;
          end
        end

        SIZE: state <= SEGMENT;

        SEGMENT: state <= b_over_kcb ? DIV_BLOCKS : BLOCKS_KNOWN;

        DIV_BLOCKS: if (div_finish) state <= BLOCKS_KNOWN;

        BLOCKS_KNOWN: begin
          blocks_known <= 1'b1;
          if (field_error) begin
            status <= ST_DESC_ERROR;
            state  <= JOB_END;
          end else begin
            state <= multi_block ? MUL_CRC : ZC_COMPARE;
          end
        end

        MUL_CRC: if (mul_done) state <= ADD_CRC;

        ADD_CRC: state <= DIV_KPRIME;

        DIV_KPRIME: if (div_finish) state <= ZC_COMPARE;

        ZC_COMPARE: state <= ZC_PICK;

        ZC_PICK: state <= ZC_LOAD;

        ZC_LOAD: state <= MUL_K;

        MUL_K: begin
          if (zc > ZC_W'(LANES)) begin
            status <= ST_DESC_ERROR;
            state  <= JOB_END;
          end else if (mul_done) begin
            state <= MUL_N;
          end
        end

        MUL_N: if (mul_done) state <= lbrm_en ? LBRM_SUM : NCB_SPAN;

        LBRM_SUM: state <= DIV_NCB;

        DIV_NCB: if (div_finish) state <= NCB_MIN;

        NCB_MIN: state <= NCB_SPAN;

        NCB_SPAN: state <= NCB_CHECK;

        // the circular buffer must reach past the filler into the parity columns
        NCB_CHECK: begin
          if (ncb_end <= (N_W + 1)'(k)) begin
            status <= ST_DESC_ERROR;
            state  <= JOB_END;
          end else if (!harq_en) begin
            state <= MUL_K0;
          end else if (harq_format == HARQ_FMT_8BIT) begin
            state <= MUL_STRIDE;
          end else begin
            state <= DIV_COLUMNS;
          end
        end

        DIV_COLUMNS: if (div_finish) state <= MUL_COLUMNS;

        MUL_COLUMNS: if (mul_done) state <= ROUND_BYTES;

        ROUND_BYTES: state <= MUL_STRIDE;

        MUL_STRIDE: if (mul_done) state <= STRIDE_CHECK;

        STRIDE_CHECK: begin
          if (harq_bytes > harq_stride) begin
            status <= ST_DESC_ERROR;
            state  <= JOB_END;
          end else begin
            state <= MUL_K0;
          end
        end

        MUL_K0: if (mul_done) state <= DIV_K0;

        DIV_K0: if (div_finish) state <= MUL_K0_ZC;

        MUL_K0_ZC: if (mul_done) state <= DIV_SYMBOLS;

        DIV_SYMBOLS: begin
          if (div_finish) begin
            if (div_remainder != '0) begin
              status <= ST_DESC_ERROR;
              state  <= JOB_END;
            end else begin
              state <= DIV_E;
            end
          end
        end

        DIV_E: begin
          if (div_finish) begin
            // fewer symbols than blocks would leave a block with E_r = 0
            if ((div_quotient[DIV_W-1:E_W] != '0) || (div_quotient == '0)) begin
              status <= ST_DESC_ERROR;
              state  <= JOB_END;
            end else begin
              state <= MUL_SYMBOLS;
            end
          end
        end

        MUL_SYMBOLS: if (mul_done) state <= MUL_E;

        MUL_E: if (mul_done) state <= E_SUM;

        E_SUM: state <= E_CHECK;

        E_CHECK: begin
          if (((blocks_up != blocks) ? e_hi[31:E_W] : e_lo[31:E_W]) != '0) begin
            status <= ST_DESC_ERROR;
            state  <= JOB_END;
          end else begin
            state <= EMIT;
          end
        end

        EMIT: begin
          if (out_free) begin
            if (slot_killed) begin
              status <= ST_ABORTED;
              state  <= JOB_END;
            end else if (block == blocks) begin
              state <= JOB_END;
            end
          end
        end

        JOB_END: if (out_free) state <= IDLE;

        default: state <= IDLE;
      endcase

      // a kill ends the calculation, the job end token then goes out on its own
      if (slot_killed && (state != IDLE) && (state != EMIT) && (state != JOB_END)) begin
        status <= ST_ABORTED;
        state <= JOB_END;
        div_started <= 1'b0;
      end
    end
  end

  // job fields and register defaults at dispatch
  always_ff @(posedge clk) begin
    if (state == IDLE && job.valid) begin
      slot <= job.slot;
      opcode <= job.job.desc.opcode;
      bg2 <= job.job.desc.bg2;
      rv <= job.job.desc.rv;
      qm <= job.job.desc.qm;
      layers <= 3'(job.job.desc.layers_minus1) + 3'd1;
      early_term_en <= job.job.desc.early_term_en;
      retry_en <= job.job.desc.retry_en;
      harq_en <= job.job.desc.harq_en;
      lbrm_en <= job.job.desc.lbrm_en;
      tbs <= job.job.desc.tbs;
      g <= job.job.desc.g;
      tbs_lbrm <= job.job.desc.tbs_lbrm;
      max_iter <= job.job.desc.max_iter;
      if (job.job.desc.offset_override) begin
        offset <= job.job.desc.offset;
      end else begin
        offset <= job.job.desc.bg2 ? offset_bg2 : offset_bg1;
      end
      if (job.job.desc.retry_offset_override) begin
        retry_offset <= job.job.desc.retry_offset;
      end else begin
        retry_offset <= job.job.desc.bg2 ? retry_offset_bg2 : retry_offset_bg1;
      end
    end
  end

  // parameter datapath
  always_ff @(posedge clk) begin
    unique case (state)
      CHECK: begin
        field_error <= fields_bad;
        unique case (qm)
          4'd2: qm_layers <= 6'({layers, 1'b0});
          4'd4: qm_layers <= 6'({layers, 2'b00});
          4'd6: qm_layers <= 6'({layers, 2'b00}) + 6'({layers, 1'b0});
          4'd8: qm_layers <= 6'({layers, 3'b000});
          default: qm_layers <= 6'(layers);
        endcase
      end

      SIZE: begin
        b_size <= TBS_W'(tbs) + ((tbs >= 32'(TB_CRC24_MIN)) ? TBS_W'(24) : TBS_W'(16));
      end

      SEGMENT: begin
        multi_block <= b_over_kcb;
        if (!bg2) begin
          kb_sel <= 3'd0;
        end else if (b_size > TBS_W'(640)) begin
          kb_sel <= 3'd1;
        end else if (b_size > TBS_W'(560)) begin
          kb_sel <= 3'd2;
        end else if (b_size > TBS_W'(192)) begin
          kb_sel <= 3'd3;
        end else begin
          kb_sel <= 3'd4;
        end
        blocks  <= BLOCK_W'(1);
        b_prime <= b_size;
        k_prime <= K_W'(b_size);
      end

      DIV_BLOCKS: if (div_finish) blocks <= BLOCK_W'(div_quotient_up);

      MUL_CRC: if (mul_done) b_prime <= b_size + TBS_W'(mul_acc);

      DIV_KPRIME: if (div_finish) k_prime <= div_quotient_up;

      MUL_K: if (mul_done) k <= K_W'(mul_acc);

      MUL_N: begin
        if (mul_done) begin
          n   <= N_W'(mul_acc);
          ncb <= N_W'(mul_acc);
        end
      end

      LBRM_SUM: begin
        logic [DIV_W+1:0] triple;
        triple = {2'b00, tbs_lbrm} + {1'b0, tbs_lbrm, 1'b0};
        lbrm_limit <= (triple[DIV_W+1:DIV_W] != '0) ? '1 : triple[DIV_W-1:0];
      end

      DIV_NCB: if (div_finish) ncb_quotient <= div_quotient;

      NCB_MIN: if (ncb_quotient < DIV_W'(n)) ncb <= N_W'(ncb_quotient);

      NCB_SPAN: begin
        ncb_end <= (N_W + 1)'(ncb) + (N_W + 1)'({zc, 1'b0});
        harq_block_bytes <= 32'({(N_W - 5)'(ncb[N_W-1:6]) + (N_W - 5)'(ncb[5:0] != '0), 6'd0});
      end

      // the format is taken once per job, in the step that starts the stride check
      NCB_CHECK: begin
        job_format <= harq_en ? harq_format : HARQ_FMT_8BIT;
        zc_bytes   <= column_bytes(harq_format, zc);
      end

      // the last column holds the remainder, or a whole Zc when Zc divides Ncb
      DIV_COLUMNS: begin
        if (div_finish) begin
          if (div_remainder != '0) begin
            full_columns <= MUL_B_W'(div_quotient);
            last_lanes   <= ZC_W'(div_remainder);
          end else begin
            full_columns <= MUL_B_W'(div_quotient) - MUL_B_W'(1);
            last_lanes   <= zc;
          end
        end
      end

      MUL_COLUMNS: begin
        last_bytes <= column_bytes(job_format, last_lanes);
        if (mul_done) begin
          harq_data_bytes <= N_W'(mul_acc) + N_W'(last_bytes);
        end
      end

      ROUND_BYTES: begin
        logic [N_W-6:0] words;
        words = (N_W - 5)'(harq_data_bytes[N_W-1:6]) + (N_W - 5)'(harq_data_bytes[5:0] != '0);
        harq_block_bytes <= 32'({words, 6'd0});
      end

      MUL_STRIDE: if (mul_done) harq_bytes <= mul_acc;

      MUL_K0: if (mul_done) k0_product <= mul_acc;

      DIV_K0: if (div_finish) k0_quotient <= 8'(div_quotient);

      MUL_K0_ZC: if (mul_done) k0 <= N_W'(mul_acc);

      DIV_SYMBOLS: if (div_finish) symbols <= div_quotient;

      DIV_E: begin
        if (div_finish) begin
          symbols_per_block <= div_quotient;
          blocks_up <= blocks - BLOCK_W'(div_remainder);
        end
      end

      MUL_SYMBOLS: if (mul_done) sym_lo <= mul_acc;

      MUL_E: if (mul_done) e_lo <= mul_acc;

      E_SUM: begin
        sym_hi <= sym_lo + 32'(layers);
        e_hi <= e_lo + 32'(qm_layers);
        lo_blocks <= blocks_up;
      end

      default: ;
    endcase
  end

  // block tokens
  uln_blk_params_t params;

  always_comb begin
    params = '0;
    params.bg2 = bg2;
    params.zc = zc;
    params.set_idx = set_idx;
    params.zc_a = zc_a;
    params.zc_j = zc_j;
    params.k_prime = k_prime;
    params.k = k;
    params.n = n;
    params.ncb = ncb;
    params.k0 = k0;
    params.qm = qm;
    params.tb_crc_in_block = (blocks == BLOCK_W'(1));
    params.tb_crc24 = (tbs >= 32'(TB_CRC24_MIN));
    params.max_iter = max_iter;
    params.offset = offset;
    params.retry_offset = retry_offset;
    params.early_term_en = early_term_en;
    params.retry_en = retry_en;
    params.blocks = blocks;
    params.harq_format = job_format;
    params.harq_block_bytes = harq_en ? N_W'(harq_block_bytes) : '0;
  end

  uln_seg_emit u_emit (
      .clk(clk),
      .rst_n(rst_n),
      .load(state == E_CHECK),
      .emit_block((state == EMIT) && out_free && !slot_killed && (block != blocks)),
      .emit_end((state == JOB_END) && out_free),
      .slot(slot),
      .base_params(params),
      .lo_blocks(lo_blocks),
      .e_lo(e_lo),
      .e_hi(e_hi),
      .sym_lo(sym_lo),
      .sym_hi(sym_hi),
      .blocks_known(blocks_known),
      .status(status),
      .out_free(out_free),
      .block(block),
      .blk(blk)
  );

  // the ring position of a job matters only to the completion
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{job.job.queue_id, job.job.ring_index, job.job.seq};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
