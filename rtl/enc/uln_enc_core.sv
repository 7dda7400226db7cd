module uln_enc_core
  import uln_pkg::*;
  import uln_enc_pkg::*;
  import uln_code_rom_pkg::ENC_PARITY_READ_GAP;
#(
    parameter int unsigned LANES = 384
) (
    input logic clk,
    input logic rst_n,

    input logic load_valid,
    output logic load_ready,
    input logic [LANES-1:0] load_data,
    input logic load_last,
    input uln_blk_params_t load_params,
    input logic [SLOT_W-1:0] load_slot,

    output logic cw_valid,
    output uln_blk_params_t cw_params,
    output logic [SLOT_W-1:0] cw_slot,
    input logic cw_rd_en,
    input logic [COL_W-1:0] cw_rd_col,
    output logic [LANES-1:0] cw_rd_data,
    input logic cw_release
);

  enc_buf_state_e buf_state[ENC_BUFFERS];
  uln_blk_params_t buf_params[ENC_BUFFERS];
  logic [SLOT_W-1:0] buf_slot[ENC_BUFFERS];
  logic wr_ptr;
  logic enc_ptr;
  logic rd_ptr;
  logic [COL_W-1:0] load_col;
  logic load_take;

  logic enc_busy;
  logic enc_start;
  logic enc_bg2;
  logic [SET_W-1:0] enc_set;
  logic [ZC_W-1:0] enc_zc;
  logic [3:0] enc_zc_a;
  logic [2:0] enc_zc_j;

  logic step_rd_en;
  logic [COL_W-1:0] step_rd_col;
  logic step_valid;
  logic [ZC_W-1:0] step_shift;
  enc_tag_t step_tag;
  logic [LANES-1:0] enc_rd_data;

  logic rot_valid;
  logic [LANES-1:0] rot_data;
  enc_tag_t rot_tag;
  logic fresh;
  logic [LANES-1:0] acc;
  logic [LANES-1:0] sum;
  logic wr_en;
  logic block_done;

  // the program's gap must cover a parity column's path from its last read to its write
  if (ENC_PARITY_READ_GAP < ENC_SHIFTER_STAGES + 2) begin : g_bad_gap
    $error("the code table lets a parity column be read before the encoder writes it");
  end

  // load side
  assign load_ready = rst_n && (buf_state[wr_ptr] == BUF_EMPTY || buf_state[wr_ptr] == BUF_FILL);
  assign load_take  = load_valid && load_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr   <= 1'b0;
      load_col <= '0;
    end else if (load_take) begin
      if (load_last) begin
        wr_ptr   <= !wr_ptr;
        load_col <= '0;
      end else begin
        load_col <= load_col + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_take && buf_state[wr_ptr] == BUF_EMPTY) begin
      buf_params[wr_ptr] <= load_params;
      buf_slot[wr_ptr]   <= load_slot;
    end
  end

  // encoder start and finish
  assign enc_start  = !enc_busy && buf_state[enc_ptr] == BUF_FULL;
  assign block_done = wr_en && rot_tag.final_step;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enc_busy <= 1'b0;
      enc_ptr  <= 1'b0;
    end else if (enc_start) begin
      enc_busy <= 1'b1;
    end else if (block_done) begin
      enc_busy <= 1'b0;
      enc_ptr  <= !enc_ptr;
    end
  end

  always_ff @(posedge clk) begin
    if (enc_start) begin
      enc_bg2  <= buf_params[enc_ptr].bg2;
      enc_set  <= buf_params[enc_ptr].set_idx;
      enc_zc   <= buf_params[enc_ptr].zc;
      enc_zc_a <= buf_params[enc_ptr].zc_a;
      enc_zc_j <= buf_params[enc_ptr].zc_j;
    end
  end

  // reader side
  assign cw_valid  = rst_n && buf_state[rd_ptr] == BUF_CODED;
  assign cw_params = buf_params[rd_ptr];
  assign cw_slot   = buf_slot[rd_ptr];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr <= 1'b0;
    end else if (cw_valid && cw_release) begin
      rd_ptr <= !rd_ptr;
    end
  end

  // buffer ownership
  for (genvar b = 0; b < ENC_BUFFERS; b++) begin : g_state
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        buf_state[b] <= BUF_EMPTY;
      end else begin
        case (buf_state[b])
          BUF_EMPTY, BUF_FILL: begin
            if (load_take && wr_ptr == 1'(b)) begin
              buf_state[b] <= load_last ? BUF_FULL : BUF_FILL;
            end
          end
          BUF_FULL: begin
            if (enc_start && enc_ptr == 1'(b)) begin
              buf_state[b] <= BUF_ENCODE;
            end
          end
          BUF_ENCODE: begin
            if (block_done && enc_ptr == 1'(b)) begin
              buf_state[b] <= BUF_CODED;
            end
          end
          default: begin
            if (cw_valid && cw_release && rd_ptr == 1'(b)) begin
              buf_state[b] <= BUF_EMPTY;
            end
          end
        endcase
      end
    end
  end

  uln_enc_steps u_steps (
      .clk(clk),
      .rst_n(rst_n),
      .start(enc_start),
      .bg2(enc_bg2),
      .set_idx(enc_set),
      .zc(enc_zc),
      .zc_a(enc_zc_a),
      .zc_j(enc_zc_j),
      .rd_en(step_rd_en),
      .rd_col(step_rd_col),
      .out_valid(step_valid),
      .out_shift(step_shift),
      .out_last(step_tag.last),
      .out_final(step_tag.final_step),
      .out_dest(step_tag.dest)
  );

  uln_enc_bank #(
      .LANES(LANES)
  ) u_bank (
      .clk(clk),
      .rst_n(rst_n),
      .load_wr_en(load_take),
      .load_wr_buf(wr_ptr),
      .load_wr_col(load_col),
      .load_wr_data(load_data),
      .enc_buf(enc_ptr),
      .enc_rd_en(step_rd_en),
      .enc_rd_col(step_rd_col),
      .enc_rd_data(enc_rd_data),
      .enc_wr_en(wr_en),
      .enc_wr_col(rot_tag.dest),
      .enc_wr_data(sum),
      .cw_rd_en(cw_rd_en),
      .cw_rd_buf(rd_ptr),
      .cw_rd_col(cw_rd_col),
      .cw_rd_data(cw_rd_data)
  );

  uln_qc_shifter #(
      .LANES (LANES),
      .WIDTH (1),
      .TAG_W ($bits(enc_tag_t)),
      .STAGES(ENC_SHIFTER_STAGES)
  ) u_shifter (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(step_valid),
      .in_data(enc_rd_data),
      .in_shift(step_shift),
      .in_zc(enc_zc),
      .in_tag(step_tag),
      .out_valid(rot_valid),
      .out_data(rot_data),
      .out_tag(rot_tag)
  );

  // accumulate one job, write its parity column at the last circulant
  assign sum   = (fresh ? '0 : acc) ^ rot_data;
  assign wr_en = rot_valid && rot_tag.last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh <= 1'b1;
    end else if (rot_valid) begin
      fresh <= rot_tag.last;
    end
  end

  always_ff @(posedge clk) begin
    if (rot_valid) begin
      acc <= sum;
    end
  end

endmodule
