`default_nettype none
module uln_core_issue_chk #(
    parameter int unsigned CHAN_LATENCY = 2
) (
    input logic clk,
    input logic rst_n,
    input logic chan_rd_en,
    input logic chan_rd_take,
    input logic read_valid,
    input logic read_use_app,
    input logic read_forward
);

  // channel words made since the last reset
  // The channel memory's output stage is not reset, and a decoder read in flight at a reset still
  // loads it in the reset cycle. Only a read taken with rst_n high makes a word the issue may use.
  logic [CHAN_LATENCY-2:0] taken_pipe;
  logic word_fresh;
  logic chan_word_used;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_pipe <= '0;
      word_fresh <= 1'b0;
    end else begin
      taken_pipe <= (CHAN_LATENCY - 1)'({taken_pipe, chan_rd_en && chan_rd_take});
      if (taken_pipe[CHAN_LATENCY-2]) begin
        word_fresh <= 1'b1;
      end
    end
  end

  assign chan_word_used = read_valid && !read_use_app && !read_forward;

  a_chan_word_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) chan_word_used |-> word_fresh);

endmodule
`default_nettype wire
