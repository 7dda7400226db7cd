module uln_rm_interleave
  import uln_pkg::*;
  import uln_rm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic run_valid,
    output logic run_ready,
    input rm_run_t run,

    output logic chunk_valid,
    input logic chunk_ready,
    output rm_chunk_t chunk
);

  // runs of the open window, the last stream's run is used as it arrives
  logic [MAX_QM-1:0][RUN_BITS-1:0] runs;
  logic [MAX_QM-1:0][RUN_BITS-1:0] runs_now;
  logic window_end;
  logic out_free;
  logic [OUT_BITS-1:0] interleaved;
  logic [OUT_LEN_W-1:0] total;

  assign out_free   = !chunk_valid || chunk_ready;
  assign window_end = run.job_end || (32'(run.stream) + 1 == 32'(run.qm));
  assign run_ready  = !window_end || out_free;

  always_comb begin
    for (int j = 0; j < int'(MAX_QM); j++) begin
      runs_now[j] = (STREAM_W'(j) == run.stream) ? run.bits : runs[j];
    end
  end

  // symbol k of the window carries bit k of every stream's run
  always_comb begin
    interleaved = '0;
    total = OUT_LEN_W'(run.len);
    unique case (run.qm)
      4'd2: begin
        total = OUT_LEN_W'({run.len, 1'b0});
        for (int k = 0; k < int'(RUN_BITS); k++) begin
          for (int j = 0; j < 2; j++) begin
            interleaved[k*2+j] = runs_now[j][k];
          end
        end
      end
      4'd4: begin
        total = OUT_LEN_W'({run.len, 2'b00});
        for (int k = 0; k < int'(RUN_BITS); k++) begin
          for (int j = 0; j < 4; j++) begin
            interleaved[k*4+j] = runs_now[j][k];
          end
        end
      end
      4'd6: begin
        total = OUT_LEN_W'({run.len, 2'b00}) + OUT_LEN_W'({run.len, 1'b0});
        for (int k = 0; k < int'(RUN_BITS); k++) begin
          for (int j = 0; j < 6; j++) begin
            interleaved[k*6+j] = runs_now[j][k];
          end
        end
      end
      4'd8: begin
        total = OUT_LEN_W'({run.len, 3'b000});
        for (int k = 0; k < int'(RUN_BITS); k++) begin
          for (int j = 0; j < 8; j++) begin
            interleaved[k*8+j] = runs_now[j][k];
          end
        end
      end
      default: interleaved[RUN_BITS-1:0] = runs_now[0];
    endcase
  end

  always_ff @(posedge clk) begin
    if (run_valid && run_ready && !window_end) begin
      runs[run.stream] <= run.bits;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chunk_valid <= 1'b0;
    end else if (out_free) begin
      chunk_valid <= run_valid && window_end;
    end
  end

  always_ff @(posedge clk) begin
    if (out_free && run_valid && window_end) begin
      chunk.job_end <= run.job_end;
      chunk.slot <= run.slot;
      chunk.end_status <= run.end_status;
      chunk.blocks <= run.blocks;
      chunk.len <= run.job_end ? '0 : total;
      chunk.bits <= interleaved;
    end
  end

endmodule
