module uln_rr_deinterleave
  import uln_pkg::*;
  import uln_rr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic  in_valid,
    output logic  in_ready,
    input  beat_t in_beat,

    output logic out_valid,
    input  logic out_ready,
    output run_t out_run
);

  localparam int unsigned BUFFERS = 2;
  localparam int unsigned WINDOW_LLRS = MAX_QM * RUN_LLRS;

  typedef struct packed {
    logic [QM_W-1:0] qm;
    logic [QM_W-1:0] qm_last;
    logic [RUN_COUNT_W-1:0] count;
    logic block_last;
  } window_info_t;

  // two window buffers, one filling while the other empties
  logic [BUFFERS-1:0][MAX_QM-1:0][RUN_LLRS-1:0][CH_LLR_W-1:0] window_llr;
  window_info_t [BUFFERS-1:0] window_info;
  logic [BUFFERS-1:0] full;
  logic write_sel;
  logic read_sel;
  logic [WINDOW_BEAT_W-1:0] write_beat;
  logic [STREAM_W-1:0] read_stream;

  logic write_take;
  logic emit_valid;
  logic emit_ready;
  logic emit_take;
  logic emit_last;
  window_info_t read_info;
  logic [WINDOW_LLRS-1:0][CH_LLR_W-1:0] read_window;
  llr_vec_t gathered;
  run_t emit_run;

  assign in_ready   = !full[write_sel];
  assign write_take = in_valid && in_ready;

  assign read_info  = window_info[read_sel];
  assign emit_valid = full[read_sel];
  assign emit_take  = emit_valid && emit_ready;
  assign emit_last  = ({1'b0, read_stream} == read_info.qm_last);

  // fill side
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_sel  <= 1'b0;
      write_beat <= '0;
    end else if (write_take) begin
      if (in_beat.window_last) begin
        write_sel  <= !write_sel;
        write_beat <= '0;
      end else begin
        write_beat <= write_beat + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_take) begin
      window_llr[write_sel][write_beat] <= in_beat.llr;
      if (in_beat.window_last) begin
        window_info[write_sel] <= '{
            qm: in_beat.qm,
            qm_last: in_beat.qm - 1'b1,
            count: in_beat.block_last ? in_beat.last_symbols : RUN_COUNT_W'(RUN_LLRS),
            block_last: in_beat.block_last
        };
      end
    end
  end

  // drain side
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full <= '0;
      read_sel <= 1'b0;
      read_stream <= '0;
    end else begin
      if (write_take && in_beat.window_last) begin
        full[write_sel] <= 1'b1;
      end
      if (emit_take) begin
        if (emit_last) begin
          full[read_sel] <= 1'b0;
          read_sel <= !read_sel;
          read_stream <= '0;
        end else begin
          read_stream <= read_stream + 1'b1;
        end
      end
    end
  end

  // gather every qm-th llr, starting at the stream's own
  assign read_window = window_llr[read_sel] >> (CH_LLR_W * read_stream);

  always_comb begin
    for (int k = 0; k < RUN_LLRS; k++) begin
      unique case (read_info.qm)
        4'd2: gathered[k] = read_window[2*k];
        4'd4: gathered[k] = read_window[4*k];
        4'd6: gathered[k] = read_window[6*k];
        4'd8: gathered[k] = read_window[8*k];
        default: gathered[k] = read_window[k];
      endcase
    end
  end

  assign emit_run = '{
          stream: read_stream,
          count: read_info.count,
          block_last: read_info.block_last && emit_last,
          llr: gathered
      };

  // output register, ready stops here
  uln_skid #(
      .WIDTH($bits(run_t))
  ) u_out_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(emit_valid),
      .in_ready(emit_ready),
      .in_data(emit_run),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_run)
  );

endmodule
