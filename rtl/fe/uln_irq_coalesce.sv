module uln_irq_coalesce (
    input logic clk,
    input logic rst_n,

    input logic record_written,
    input logic error_level,
    input logic completion_clear,
    input logic harq_full_event = 1'b0,
    input logic harq_full_clear = 1'b0,
    input logic [15:0] coal_count,
    input logic [31:0] coal_timer,
    input logic [2:0] irq_enable,

    output logic [2:0] irq_status,
    output logic [15:0] irq_pending,
    output logic irq
);

  logic completion;
  logic error_seen;
  logic harq_full;
  logic timer_run;
  logic [31:0] timer;
  logic count_hit;
  logic timer_hit;
  logic irq_q;

  assign count_hit = (coal_count != '0) && (irq_pending >= coal_count);
  assign timer_hit = (coal_timer != '0) && timer_run && (timer >= coal_timer);

  // a record written in the same cycle as the acknowledge counts after it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_pending <= '0;
      timer_run <= 1'b0;
      timer <= '0;
      completion <= 1'b0;
    end else begin
      if (completion_clear) begin
        irq_pending <= {15'h0, record_written};
      end else if (record_written && irq_pending != '1) begin
        irq_pending <= irq_pending + 16'd1;
      end

      // timer starts with the oldest unacknowledged record
      if (completion_clear || (record_written && !timer_run)) begin
        timer_run <= record_written;
        timer <= 32'd1;
      end else if (timer_run && timer != '1) begin
        timer <= timer + 32'd1;
      end

      if (completion_clear) begin
        completion <= 1'b0;
      end else if (count_hit || timer_hit) begin
        completion <= 1'b1;
      end
    end
  end

  // error level, full invalid-process table and line
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_seen <= 1'b0;
      harq_full <= 1'b0;
      irq_q <= 1'b0;
    end else begin
      error_seen <= error_level;
      if (harq_full_event) begin
        harq_full <= 1'b1;
      end else if (harq_full_clear) begin
        harq_full <= 1'b0;
      end
      irq_q <= |(irq_status & irq_enable);
    end
  end

  assign irq_status = {harq_full, error_seen, completion};
  assign irq = rst_n && irq_q;

endmodule
