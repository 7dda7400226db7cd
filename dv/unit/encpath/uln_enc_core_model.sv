// testbench stand-in for the encoder core: checks the loaded systematic columns against the
// model's codeword and returns the model's codeword
module uln_enc_core
  import uln_pkg::*;
  import encpath_tb_pkg::*;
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

  typedef struct {
    uln_blk_params_t params;
    logic [SLOT_W-1:0] slot;
    int base;
    longint unsigned ready_at;
  } block_t;

  block_t blocks[$];
  longint unsigned cycle = 0;
  int col = 0;
  int base = 0;
  uln_blk_params_t params;
  logic [SLOT_W-1:0] slot;
  logic [LANES-1:0] rd_q;

  // one block encoding while one is read, encoding takes about one cycle per circulant
  assign load_ready = rst_n && (blocks.size() < 2);

  always @(posedge clk) begin
    cycle <= cycle + 1;
    cw_rd_data <= rd_q;
    if (!rst_n) begin
      blocks.delete();
      col = 0;
      cw_valid <= 1'b0;
    end else begin
      if (load_valid && load_ready) begin
        logic [LANES-1:0] expect_col;
        if (col == 0) begin
          params = load_params;
          slot   = load_slot;
          base   = cw_base[job_of_slot[load_slot]][int'(load_params.block)];
        end
        expect_col = LANES'(cw_mem[base+col]);
        if (load_data !== expect_col) begin
          load_errors++;
          if (load_errors < 5) begin
            $display("FAIL load: job %0d block %0d column %0d differs from the model",
                     job_of_slot[slot], params.block, col);
          end
        end
        if (load_last != (col == (params.bg2 ? int'(BG2_INFO_COLS) : int'(BG1_INFO_COLS)) - 1)) begin
          load_errors++;
          $display("FAIL load: load_last on column %0d", col);
        end
        if (load_last) begin
          blocks.push_back('{params, slot, base, cycle + (params.bg2 ? BG2_EDGES : BG1_EDGES)});
          loaded_blocks++;
          col = 0;
        end else begin
          col++;
        end
      end
      if (cw_release && cw_valid) begin
        void'(blocks.pop_front());
        cw_valid <= 1'b0;
      end else begin
        cw_valid <= (blocks.size() != 0) && (blocks[0].ready_at <= cycle);
        if (blocks.size() != 0) begin
          cw_params <= blocks[0].params;
          cw_slot   <= blocks[0].slot;
        end
      end
      if (cw_rd_en) begin
        if (!cw_valid || blocks.size() == 0) begin
          load_errors++;
          $display("FAIL read of column %0d with no coded block held", cw_rd_col);
        end else begin
          rd_q <= LANES'(cw_mem[blocks[0].base+int'(cw_rd_col)]);
        end
      end
    end
  end

endmodule
