module uln_term
  import uln_pkg::*;
  import uln_core_pkg::*;
#(
    parameter int unsigned LANES = 384
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic early_term_en,
    input logic [LAYER_W:0] target,
    input logic [LANES-1:0] lane_mask,

    input logic wr_valid,
    // only the position flags and the sweep matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input upd_tag_t wr_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [LANES-1:0] wr_hd,
    input logic [LANES-1:0] wr_old_hd,

    output logic stop,
    output logic stop_next,
    output logic attempt_end,
    output logic syndrome_ok,
    output logic [ITER_W-1:0] iterations
);

  logic [LANES-1:0] parity;
  logic [LANES-1:0] changed;
  logic [LANES-1:0] parity_next;
  logic [LANES-1:0] changed_next;
  logic [LAYER_W:0] count;
  logic [LAYER_W:0] count_next;
  logic layer_done;
  logic layer_fail;
  logic layer_changed;
  logic early_stop;

  // per-lane check parity and change over the layer's writes
  always_comb begin
    if (wr_tag.first) begin
      parity_next  = wr_hd;
      changed_next = wr_hd ^ wr_old_hd;
    end else begin
      parity_next  = parity ^ wr_hd;
      changed_next = changed | (wr_hd ^ wr_old_hd);
    end
  end

  assign layer_done = wr_valid && wr_tag.last;
  assign layer_fail = |(parity_next & lane_mask);
  assign layer_changed = |(changed_next & lane_mask);

  always_ff @(posedge clk) begin
    if (wr_valid) begin
      parity  <= parity_next;
      changed <= changed_next;
    end
  end

  // consecutive satisfied layers, held at the target once reached
  always_comb begin
    if (layer_fail) begin
      count_next = '0;
    end else if (layer_changed) begin
      count_next = (LAYER_W + 1)'(1);
    end else if (count >= target) begin
      count_next = target;
    end else begin
      count_next = count + 1'b1;
    end
  end

  assign early_stop = early_term_en && (count_next >= target);

  // The stop is registered in the cycle after the layer's last write, which is the earliest
  // cycle the next layer can write, and blocks that write. Its next value is given out as well,
  // because the memories register their write enables.
  always_comb begin
    if (start) begin
      stop_next = 1'b0;
    end else if (layer_done && !stop) begin
      stop_next = early_stop;
    end else begin
      stop_next = stop;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stop <= 1'b0;
    end else begin
      stop <= stop_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      count <= '0;
      attempt_end <= 1'b0;
      iterations <= '0;
    end else if (layer_done && !stop) begin
      count <= count_next;
      iterations <= wr_tag.sweep;
      attempt_end <= wr_tag.attempt_last || early_stop;
    end
  end

  assign syndrome_ok = (count >= target);

endmodule
