module uln_seg_emit
  import uln_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic load,
    input logic emit_block,
    input logic emit_end,
    input logic [SLOT_W-1:0] slot,
    input uln_blk_params_t base_params,
    input logic [BLOCK_W-1:0] lo_blocks,
    input logic [31:0] e_lo,
    input logic [31:0] e_hi,
    input logic [31:0] sym_lo,
    input logic [31:0] sym_hi,
    input logic blocks_known,
    input logic [7:0] status,
    output logic out_free,
    output logic [BLOCK_W-1:0] block,
    uln_blk_if.source blk
);

  logic [BLOCK_W-1:0] lo_left;
  logic use_hi;
  logic [31:0] llr_sum;
  logic [31:0] csi_sum;
  uln_blk_params_t params;

  // token register
  logic out_valid;
  uln_tok_kind_e out_kind;
  logic [SLOT_W-1:0] out_slot;
  uln_blk_params_t out_params;
  logic [31:0] out_llr_offset;
  logic [31:0] out_csi_offset;
  logic [7:0] out_end_status;

  assign blk.valid = out_valid;
  assign blk.kind = out_kind;
  assign blk.slot = out_slot;
  assign blk.params = out_params;
  assign blk.llr_offset = out_llr_offset;
  assign blk.csi_offset = out_csi_offset;
  assign blk.end_status = out_end_status;

  assign out_free = !out_valid || blk.ready;

  always_comb begin
    params = base_params;
    params.e = use_hi ? E_W'(e_hi) : E_W'(e_lo);
    params.block = block;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (emit_block || emit_end) begin
      out_valid <= 1'b1;
    end else if (blk.ready) begin
      out_valid <= 1'b0;
    end
  end

  // block counter and buffer offsets
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block   <= '0;
      lo_left <= '0;
      use_hi  <= 1'b0;
      llr_sum <= '0;
      csi_sum <= '0;
    end else if (load) begin
      block   <= '0;
      lo_left <= lo_blocks;
      use_hi  <= (lo_blocks == '0);
      llr_sum <= '0;
      csi_sum <= '0;
    end else if (emit_block) begin
      block   <= block + 1'b1;
      lo_left <= lo_left - 1'b1;
      if (lo_left == BLOCK_W'(1)) begin
        use_hi <= 1'b1;
      end
      llr_sum <= llr_sum + (use_hi ? e_hi : e_lo);
      csi_sum <= csi_sum + (use_hi ? sym_hi : sym_lo);
    end
  end

  always_ff @(posedge clk) begin
    if (emit_block) begin
      out_kind <= TOK_BLOCK;
      out_slot <= slot;
      out_params <= params;
      out_llr_offset <= llr_sum;
      out_csi_offset <= csi_sum;
      out_end_status <= ST_OK;
    end else if (emit_end) begin
      out_kind <= TOK_JOB_END;
      out_slot <= slot;
      out_params <= '0;
      out_params.blocks <= blocks_known ? base_params.blocks : '0;
      out_llr_offset <= '0;
      out_csi_offset <= '0;
      out_end_status <= status;
    end
  end

endmodule
