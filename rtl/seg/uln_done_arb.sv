module uln_done_arb
  import uln_pkg::*;
(
    input logic clk,
    input logic rst_n,
    uln_job_done_if.sink dec,
    uln_job_done_if.sink enc,
    uln_job_done_if.source done
);

  logic enc_first;
  logic held;
  logic held_enc;
  logic pick_enc;

  // alternate priority so neither path starves the other, and keep a grant that was not taken
  // because a result arriving later must not replace the one already shown
  always_comb begin
    if (held) begin
      pick_enc = held_enc;
    end else begin
      pick_enc = enc.valid && (enc_first || !dec.valid);
    end
  end

  assign done.valid  = dec.valid || enc.valid;
  assign done.slot   = pick_enc ? enc.slot : dec.slot;
  assign done.result = pick_enc ? enc.result : dec.result;
  assign dec.ready   = done.ready && !pick_enc;
  assign enc.ready   = done.ready && pick_enc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enc_first <= 1'b0;
      held <= 1'b0;
      held_enc <= 1'b0;
    end else begin
      held <= done.valid && !done.ready;
      held_enc <= pick_enc;
      if (done.valid && done.ready) begin
        enc_first <= !pick_enc;
      end
    end
  end

endmodule
